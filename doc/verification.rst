=========================
Tamarisk-DPD verification
=========================

.. sectnum::

The block is verified by self-checking simulation at two levels. Unit
testbenches check single units, and top-level cases drive the whole block
through its ports. The expected values come from the transaction-level
reference model, which is written from the interface specification alone,
and for the static cases from the register tables of the specification.
The proofs of bank exclusivity, swap atomicity and supervisor recovery are
described in the document "Tamarisk-DPD formal proofs".

Top-level cases
===============

A top-level case is a folder made by the case generator
(``python3 dv/model/make_case.py CASE OUTDIR``, optionally with ``--seed N``)
and run by the SystemVerilog testbench with the plusarg ``+case=OUTDIR``.
Figures measured from the output dump are checked afterwards by
``python3 dv/model/check_case.py CASE OUTDIR``, which prints the figure and
exits with 0 on a pass and 1 on a failure. A case that lists no check, and an
expect file that compares no line, fail. Case definitions live under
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
with ``$fatal`` so that the simulator exits with a non-zero status. ``make
test`` passes a case only when the simulator exits with 0 and the log holds
the line ``CASE <name> PASS`` whole. A unit test passes in the same way on
the closing line of its testbench, which ``dv/tests.mk`` gives for each
testbench top as an anchored pattern (``tdpd_coef_tb: 1 passed, 0 failed``,
``CFR unit PASS: N cycles compared`` and so on). A top without a pattern
fails.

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
``tdpd_tb_env_chk.sv``     Reset, fill and valid checks of the supply stream
``tdpd_tb_apb_chk.sv``     APB4 protocol checks seen from the master
``tdpd_pa_model.sv``       PA models of the observation path
``tdpd_et_plant.sv``       Supply modulator of the envelope-tracking plant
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

The commands below extend the command file. They serve the static cases
and the CFR cases, and ``log`` and ``logw`` serve the cases whose expected
values depend on the exact cycle of a transfer.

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
``log ADDR``                   APB read that must complete without ``pslverr``. The
                               line ``r SETUP DONE ADDR DATA RELEASE LINE0`` is
                               appended to ``reads.txt`` of the case folder. SETUP
                               and DONE are the edges that sampled the setup phase
                               and ``pready``, RELEASE is the first edge after the
                               last reset that sampled ``rst_n`` high, and LINE0 is
                               the edge that sampled transmit line 0 (-1 before the
                               ``tx`` command).
``logw ADDR DATA``             The same for a write, logged with ``w``.
``try ADDR DATA``              APB write whose outcome is not checked. The line
                               ``SETUP DONE ADDR DATA ERR RELEASE`` is appended to
                               ``tries.txt``, with ERR the ``pslverr`` seen and the
                               edges counted as for ``log``. An unknown ``pslverr``
                               fails the case.
``record ADDR``                APB read that must complete without ``pslverr``. The
                               address and data are appended to ``record.txt`` in
                               the case folder, and the post-check judges them.
``obsrecord N``                Append the observation beat of each of the next N
                               edges to ``obs_record.txt`` as ``EDGE V DATA``, with
                               ``s_axis_obs_tvalid`` as V and the edge counted as for
                               ``log``. A later ``obsrecord`` sets a new end.
``write_strb_err A D S``       APB write of data D to address A with ``pstrb`` = S
                               that must complete with ``pslverr``.
``read_noise V``               With V = 1 every later read drives ``pwdata`` with a
                               new pseudo-random word in each cycle of its transfer.
                               V = 0 restores zero, the default.
``env_expect FILE P``          Compare ``m_axis_env`` with FILE from transmit output
                               line -P on. Line i of the file holds ``V DATA`` (16
                               hexadecimal digits, lane 3 first) or ``X`` for the
                               beat sampled with transmit output line i - P. It
                               turns off the check of the reset codes and must come
                               before the ``tx`` command.
``env_dump FILE``              Write ``LINE V DATA`` of every supply beat from the
                               first line of ``env_expect`` on (from line 0 without
                               it).
``env_nocheck``                Turn off the check of the reset codes for a case that
                               changes the supply settings without an expected
                               stream. The reset, fill and valid checks remain.
``envrecord FIRST LAST``       Append ``LINE V DATA`` of the supply beat that leaves
                               with each transmit output line FIRST to LAST to
                               ``env_record.txt``. Further windows may follow.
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
                                            and ``pslverr`` only on an edge that
                                            completes a transfer or samples ``rst_n``
                                            low
Completing edge                             ``pslverr`` is known, and so is ``prdata`` of
                                            a read
Every edge                                  ``paddr``, ``pwrite`` and ``pstrb`` are held
                                            through a transfer and ``pwdata`` through a
                                            write, and every access phase follows a
                                            setup phase
Every edge                                  ``m_axis_env_tvalid`` equals ``rst_n`` as
                                            sampled on the edge before, and
                                            ``m_axis_env`` is known
Beat loaded in reset or at edges 0 to 47    Every code of ``m_axis_env_tdata`` is 0xFFFF
after it
Later beats, no ``env_expect``              Every code is 0xFFFF, the code of the reset
                                            settings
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

==========================  ==============================================================
Case                        Checks
==========================  ==============================================================
``reg_reset_values``        Every readable register and table word of every window after
                            reset except the capture buffers, whose contents are
                            undefined, the statistics status also while the histogram
                            clears, and a first transfer one wait state late
``reg_config_rw``           Every shadow register at its limits, out-of-range writes
                            refused with the old value kept, byte strobes and partial
                            writes, writes to read-only registers refused, active values
                            unchanged without an apply
``reg_access_errors``       Unmapped windows and words, unaligned addresses, read data
                            zero, no effect on neighbouring registers, the access-error
                            status bit
``irq_status_enable``       Status without enable, irq timing on enable, clear and
                            disable, write one to clear with and without strobes,
                            ``IRQ_PENDING``, refused start and cold start in byte 3 of
                            ``IRQ_STATUS1``, stop and clear trip without effect
``apply_pending``           Pending bit in the cycle after the command, copy to the
                            active registers, apply-done event, identity swap on a
                            structure change, empty apply, apply without structure
                            change
``bank_window``             Identity banks, refused write to the active bank with its
                            flag and event, 18-bit sign extension, ``pstrb`` ignored,
                            firmware swap, copy
``reset_first_access``      Reads, writes and errors with their setup phase in the first
                            cycle after resets of 1 to 4 cycles, one wait state late
``reset_traffic``           Resets by command and in the background under stream and APB
                            traffic, transfers cut in their setup phase and in their wait
                            states, beats offered in reset and in the first cycle after
                            it never transmitted, gap beats with random data
``apply_modes``             Every change of ``SUP_MODE`` by an apply while stopped, a swap
                            refused while adaptation runs with its sticky bit and event, a
                            swap taken after the stop, resets while adaptation runs and two
                            cycles after an apply command
``reg_window_errors``       Unlisted words of the actuator, CFR, engine, alignment,
                            statistics and capture windows, writes to their read-only
                            registers, and writes to the three capture buffers
``command_combinations``    Two or more ``COMMAND`` bits in one write while stopped and
                            while running: start with stop, start with cold start, swap
                            with stop, refusals with one event, clear trip without a trip,
                            apply with stop, with start and with swap
``bank_swap_order``         Slot writes and copies at once after a firmware swap, on the
                            swapped roles, two swaps back to back, three wait states
``bank_structure_edge``     A read, a write to either bank and a copy that meet the
                            identity load of a structure change, taken one edge late on
                            the new roles
``reset_cut_transfer``      A bank slot write cut by reset at each of its edges, global
                            writes, a start and an apply cut in their access phase, a read
                            of every unit window, of ``STATUS`` and two reads with
                            ``pslverr`` cut at each edge, none with an effect, mostly by
                            resets of one edge
``capture_arm_start``       Frozen mode, transmit idle: a firmware arm judged two edges
                            after a start refused while the supervisor's arm is taken, a
                            stop write that ends the supervisor's capture and freezes, an
                            arm refused in the frozen idle state, an arm taken after the
                            stop, and a start while that capture waits, after whose end
                            the supervisor arms its own
``reset_one_edge``          Resets of one edge under stream traffic, from R = 4 applied,
                            both banks written and swapped back, a shaping table written and
                            a capture held before its trigger, with reads of the reset values
                            from the first cycle after reset
``apply_swap_wait``         A firmware swap completed while an apply waits for the 20-edge
                            spacing after the apply before it, the swap first, then the
                            apply, with the bank and apply status after both
``reg_read_noise``          The five status registers read at reset and after a swap and
                            a manual arm, with ``pwdata`` changing in every cycle of each
                            read
==========================  ==============================================================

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
unit) and ``dv/model/tdpd_model/align.py`` (correlation, checks, delay hold,
Farrow interpolator, CORDIC, normalization and evaluate sums). Both follow
the Capture and Alignment sections of the interface specification bit for
bit. The cases are built by ``dv/model/tdpd_model/obscase.py`` and defined
in ``dv/tests/cases/capture_cases.py`` and
``dv/tests/cases/align_cases.py``.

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
``env_tvalid``    in    1      ``m_axis_env_tvalid`` of the block
``env_tdata``     in    64     ``m_axis_env_tdata`` of the block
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

===================  =========  =======================================================
Key                  Default    Meaning
===================  =========  =======================================================
``enable``           0          1 selects the path as the observation source
``pa``               0          0 pass-through, 1 arctangent PA, 2 Wiener-Hammerstein PA,
                                3 Wiener-Hammerstein PA on the tracked supply
``pa_drive``         1          Linear scale of the PA input
``pa_gain``          1          Linear gain of the PA output, for a drifting PA
``pa_phase``         0          Phase of the PA output in degrees, for a drifting PA
``delay_cycles``     0          Delay in cycles
``delay_samples``    4          Delay in samples
``fraction``         0          Fractional delay in samples
``gain``             1          Linear gain of the coupler and receiver
``phase``            0          Phase of the coupler and receiver in degrees
``noise_dbfs``       off        Noise power in dB relative to a full-scale complex sample
``snr``              off        Noise set as ``signal_dbfs`` - ``snr``, used before ``noise_dbfs``
``signal_dbfs``      -15        Nominal observation power for ``snr``
``adc_bits``         14         ADC resolution
``dead``             0          1 observation zero with tvalid high, 2 tvalid low
``valid_mode``       0          0 tvalid always high, 1 tvalid follows the delayed block tvalid
``drop``             0          Number of coming cycles with tvalid low (missing beats)
``seed``             1          Restarts the noise generator
``clear``            -          Clears the PA filter state and the modulator
``pa_nominal``       30         Supply in volts at which PA 3 is the Wiener-Hammerstein PA
``pa_supply_phase``  30         Phase turn of PA 3 in degrees per unit of supply below
                                nominal
``et_vmin``          5          Modulator supply in volts at code 0
``et_vmax``          30         Modulator supply in volts at code 0xFFFF
``et_bandwidth``     150e6      Modulator bandwidth in Hz
``et_delay``         3.375      Modulator delay in samples after its filter
``decimation``       1          Observation decimation R, 1, 2, 4 or 8
``beat_phase``       0          Line k carries a valid beat where k - ``beat_phase`` is a
                                multiple of R
``start_line``       off        No valid beat before this line
``miss_line``        off        The beat of this line is dropped
``extra_line``       off        This line carries a valid beat whatever R gives
``silent``           0          1 removes the PA output ahead of the noise
===================  =========  =======================================================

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

The testbench instance is given below. The ``obspath`` command calls
``u_obs_path.set_param(KEY, VALUE)`` at once, with VALUE read as a decimal
real number. The observation file driver keeps the observation input when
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

The file driver then writes ``file_obs_tvalid`` and ``file_obs_tdata`` in
place of the block inputs. The PA file is a package (``tdpd_pa_model``) and
must be compiled before the path, so ``dv/tb/tdpd_tb.f`` lists
``dv/tb/tdpd_pa_model.sv``, ``dv/tb/tdpd_et_plant.sv`` and
``dv/tb/tdpd_obs_path.sv`` ahead of ``dv/tb/tdpd_tb.sv``.

PA 3 takes the supply code of each sample from ``env_tdata``, lane l of the
beat that the path samples with the transmit beat being the code of sample
l of that beat. The modulator of ``tdpd_et_plant`` turns the code into
volts, filters it and delays it, and a beat sampled with ``env_tvalid`` low
or unknown drives the highest supply. The plant is described in "Learning
on a tracked supply".

Decimated observation path
~~~~~~~~~~~~~~~~~~~~~~~~~~

At R > 1 the path forms the observation samples at full rate as at R = 1
and keeps one in R. The beat of line k then holds ADC sample l at the
full-rate sample 4k + lR of the path, so a beat spans 3R + 1 full-rate
samples. To have them by the edge that sends the beat, the path runs R - 1
cycles ahead and picks the beat out of a ring of quantized samples, so the
least delay grows by 4 (R - 1) samples (32 and 47 samples at R = 8 without
and with a fraction). The delay seen at the beats is the one set. The noise
is drawn for every full-rate sample, so a path at R > 1 draws the sequence
of R = 1.

Lines are counted from the edge that samples transmit line 0, which the
testbench gives the path when the ``tx`` command starts the transmit
stream. The link keys are counted in the same lines, so a case places its
faults against the capture's first-beat window k_0 - R + 1 to k_0 (Capture
section, "Decimated observation"). ``obs.link_mode`` gives the settings
of the modes below for a capture with its k_0 and length.

===================  ==============================================  ================================
Mode                 Settings                                        Capture outcome
===================  ==============================================  ================================
``first_early``      First beat at k_0 - R + 1                       Usable, n_0 = -4R + 4 - (D mod 4)
``first_late``       First beat at k_0                               Usable, n_0 = -(D mod 4)
``none_in_window``   ``start_line`` k_0 + 1                          Abort, case 1
``miss``             ``miss_line`` at the due edge in mid-block      Abort, case 2
``extra``            ``extra_line`` halfway between two due edges    Abort, case 3
``dead_adc``         ``dead`` 1                                      Usable, E_obs zero
``silent``           ``silent`` 1 with a noise level                 Usable, noise alone
``dead_link``        ``dead`` 2                                      Abort, case 1
===================  ==============================================  ================================

The model ``obs.path_beats`` gives the valid flags and data of every line
for a path and PA input. At R = 1 its beats, and the ``obspath`` lines of a
case, are those of the earlier releases. The unit test ``unit_obs_path_NAME``
runs the testbench path alone on 3,000 lines of OFDM at -12 dBFS with the
settings of NAME, and passes when every line's tvalid and tdata equal the
model's. The cases are listed below. All eleven passed bit for bit
(make targets ``$(BUILD)/test/unit_obs_path_NAME/result``).

=============  ==========================================================================
NAME           Path
=============  ==========================================================================
r1_noise       R = 1, arctangent PA, fraction 0.375, gain and phase, noise at -60 dBFS
r1_links       R = 1, no beat before line 301 and the beat of line 900 dropped
r2_frac        R = 2, phase 1, fraction 0.625, noise
r4_arctan      R = 4, phase 3, arctangent PA driven at 1.4, gain, phase and noise
r8_wh          R = 8, phase 5, Wiener-Hammerstein PA, the least fractional delay of 47.125
r8_short       R = 8, the least whole delay of 32 samples
links          R = 4, first beat at line 700, one beat dropped and one added
dead_adc       R = 2, zero samples with tvalid
silent         R = 4, noise alone at -45 dBFS
dead_link      R = 8, tvalid low
overrange      R = 4, observation gain 6, so the ADC clips
=============  ==========================================================================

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

The cases ``capture_arm_pass`` and ``capture_arm_rearm`` also run the
supervisor in frozen mode. Each of its captures is armed in a quiet stretch,
so the model takes the trigger from the stream alone, and the expected NMSE
is formed from the sums of the model's evaluate pass over those buffers. The
model refuses a firmware arm while adaptation runs, as the Capture section
gives.

The generator also checks each measured delay against the delay applied
to the path, within 3/64 sample. The check uses a four-carrier OFDM signal
of 393 MHz total bandwidth. A single 98 MHz carrier over a window of 1024
samples gave errors up to 0.28 sample in the same check, because the
correlation peak of a narrow signal over a short window is flat.

Cases
-----

The capture and alignment cases are listed in the table below. Every case
checks the transmit output against the input as well, except for the lines
within 100 of a reset.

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
``capture_arm_pass``    Frozen mode: a firmware arm 100 edges into the supervisor's
                        evaluate pass is refused while the input stays active, and the
                        NMSE, the baseline and the alignment results are those of the
                        supervisor's capture. After a stop a firmware capture is read
                        back in full
``capture_arm_rearm``   Frozen mode: a firmware capture busy at a start ends first and
                        the supervisor then arms its own. After each of four evaluate
                        passes twelve firmware arms, shifted by one more edge at each
                        pass, meet the supervisor's next arm and are refused, with the
                        NMSE of every capture
``align_lag_edges``     Lags -256 and +256 at L = 8K and W = 4096
``align_lag_257``       Lags -257 and +257 fail with ``ALIGN_EDGE``
``align_sweep_0`` to    Fifteen fractional delays from -256 to +256, each against the
``align_sweep_4``       model and the applied delay
``align_tone``          A tone fails the uniqueness or curvature check, OFDM after it
                        aligns
``align_dead``          Zero observation fails with ``ALIGN_QUALITY``
``align_curvature``     ``ALIGN_MIN_CURVATURE`` at 0xFFFF fails an OFDM capture with
                        ``ALIGN_CURVATURE``, and the curvature is read
``align_pa_noise``      Arctangent and Wiener-Hammerstein PAs with gain, phase and
                        noise, with a new normalization factor applied between them
``align_hold``          Phase hold kept across passes, released by an apply
``align_apb_meet``      200 APB buffer reads during the alignment
``align_stale_1k``      L = 1K after a 16K capture, samples past L keep the old
                        capture and the sums match the model
``align_stale_16k``     L = 16K after another 16K capture
``align_bad_length``    L of 1020, 1026 and 16388 fail at once
``align_stop``          A stopped pass fails with ``ALIGN_STOPPED`` and releases the hold
``align_start_busy``    A manual start with another ``LENGTH`` while a pass runs is
                        ignored, and ``CONTROL`` with both bits stops a running pass
                        and starts a pass when idle
``align_pa``            Both PA models with gain and phase, without noise
``align_hold_track``    Shift 4, path delay moved by a few 1/64 sample between five
                        captures with up to three passes each. ``DELAY``, the hold bits
                        and the sums follow the rounded step
``align_hold_jump``     Shift 4, path phase changed at every capture. Jumps of +151,
                        -65 and -240 (1/64 sample) take d_r at once and measure N
                        afresh, and a step of exactly +64 keeps both holds
``align_hold_release``  A failed correlation, a stopped pass, a refused length, an apply
                        between passes and a reset each release the delay hold.
                        ``DELAY`` is kept, and reads zero after the reset. An apply
                        500 cycles into a pass that jumps leaves both hold bits clear
                        after it, and the next pass takes d_r and a fresh N. At
                        shift 0 every d_r is taken and a jump still releases the
                        phase hold
``align_hold_shift``    Shifts 1, 3 and 11 applied in turn, each with two passes over
                        a capture that moved, so that every bit of
                        ``ALIGN_DELAY_SHIFT`` changes a step
======================  =============================================================

The cases ending in ``_path`` (``capture_1k_path``, ``capture_dead_path``,
``align_pa_path``, ``align_hold_path``, ``align_hold_track_path`` and
``align_lag_edges_path``) repeat a
case with the observation path of the testbench in place of the observation
file, set by ``obspath`` commands in the quiet stretch before each signal
segment. They expect the same results, because the path and the model agree
bit for bit. Noise is left out of them, because the testbench generator runs
from time zero and its sequence is not aligned with the case.

A failed correlation is checked for its lag, peak, side peak and quality,
and for its fraction and curvature unless the peak is at +-257, where the
neighbours are not defined. The block length, window and sums are checked
after a successful pass only.

The delay hold cases also read ``DELAY`` and bit 10 of ``STATUS`` after
every pass, which the other alignment cases leave out. Their path delays are
chosen with the model so that D = d_r - d_a takes the values at which a
faulty rule would differ: 8 and 7, -8 and -9 at the rounding of shift 4, 40
and -60 for steps of 3 and -4, and +64 and -65 at the jump limit. The
generator refuses a hold case in which these values do not occur, or in
which the stream at d_a, the phase at d_r, a kept factor or a shift with one
bit flipped would read the same as the alternative. Each hold case takes 20
to 70 s on a shared machine (generator, simulation and check). The clamp of
d_a cannot be reached, because d_r stays within -16416 to +16416 and d_a
never passes it.

The specification does not say in which cycle a correlation reads the holds,
so the update of a pass that meets an apply can go either way. The model
forms both updates, and the generator refuses a case in which they differ.
The pass of ``align_hold_release`` that meets an apply therefore jumps, and
the check falls on the hold bits after it and on the next pass, which must
take d_r and measure N afresh. The hold bits between the apply and the end
of that pass are not specified, so only busy is read there.

In ``align_lag_edges`` and in ``align_sweep_0``, ``align_sweep_1``,
``align_sweep_3`` and ``align_sweep_4`` the lag moves by more than one
sample between captures. Each such move is a jump of the delay hold, which
releases the phase hold, so N is measured afresh at every capture.

Statistics
==========

The statistics cases drive the whole block and read the statistics window
with logged transfers (``log`` and ``logw``), so that every read is placed
against the transmit stream and the last reset. The post-check replays the
unit from its four taps and compares every logged read of the window with
the value that the Statistics section gives at the edge that takes the
read. The bit-exact model is ``dv/model/tdpd_model/stat.py`` (meters, trip,
window table, FFT, bin powers, carrier sums, histogram levels and
counters), and the replay is ``dv/model/tdpd_model/statcheck.py``.
The clamped-code counter ``STAT_COUNT8`` is replayed from the supply model of
a case that compares the supply stream (``env_expect``), one count for every
beat with a clamped code.

The output tap is taken from the dump, so the meters and the trip follow the
gain that the block actually applied. The input tap holds the stream's beats
without those offered in reset or in the first cycle after it, and the CFR
tap comes from the transmit model. The observation tap holds the beats that
the testbench recorded with ``obsrecord``, in the same way, so the noise of
the observation path needs no model. A run or a histogram that reads the
observation tap at an edge that was not recorded fails the check. An apply
logged under traffic is replayed at the apply edge that the Registers
section gives. With the supervisor stopped and both CFR stages disabled, the
applied values are first used three edges after the edge that completes the
apply command, and every run uses the configuration at its snapshots. A case
that logs an apply with the supervisor running or a CFR stage enabled fails
the check, because a drain or a supervisor cycle moves that edge. A window
mean of 2^32 or more, which a lowered meter window can close, is replayed as
2^32 - 1 for both the trip and ``STAT_POWER``. A read is compared only when
the specification fixes its value. Some values depend on a latency that the
specification leaves open: the edge at which an event of another unit
reaches a counter (two cycles of spread for the actuator saturation) and a
stop between the transform of a run's last snapshot and its publication.
The clamped-code counter takes a supply beat loaded at edge e at edge
e + 1, as the envelope section gives, and is replayed at that edge. A
read whose value changes within that spread is counted as open and is not
compared. Every case must compare at least one read.

The post-checks are listed in the table below.

==================  ==========================================================================
Check               Pass condition
==================  ==========================================================================
``stat_reads``      Every compared read of the statistics window equals the replay, and each
                    supervisor event counter equals the supervisor's own count read next to it
``stat_ccdf``       The PAPR at 1e-4 taken from the 256 bins of the first histogram run, as
                    read, lies within 0.2 dB of NumPy's PAPR of the same counted samples, and
                    the bins hold every counted sample
``stat_trip``       Around every trip and clear, the output equals the actuator output of the
                    model times a gain that follows the ramp of the Actuator section exactly,
                    with its first step down two edges after the trip flag sets and its first
                    step up one edge after the clear command completes
``stat_oob``        The carrier and out-of-band powers of each logged run equal the replay of
                    its snapshots on the dump lines (output tap) or on the recorded
                    observation beats (observation tap)
``stat_oob_fall``   The out-of-band to carrier power of the last logged run lies at least
                    the case's limit below that of the first
``stat_straddle``   For at least the case's number of meter window changes, a compared read
                    of ``STAT_POWER`` returns the window that holds the apply
``stat_saturated``  For at least the case's number of windows whose exact mean is 2^32 or
                    more in every replay, a compared read of ``STAT_POWER`` returns 2^32 - 1
==================  ==========================================================================

The cases are listed in the table below, with the wall time of each case
(simulation and post-check) when three run in parallel on the CI machine.

=========================  ==================================================================  ==========
Case                       Checks                                                              Time
=========================  ==================================================================  ==========
``stat_carriers_1`` to     One to four carriers at the output, the input, the CFR output with  21 to 29 s
``stat_carriers_4``        the clip, and the output of a compressive set, runs of four
                           snapshots, every bin of a run, the powers of unused carriers, the
                           ``SPECTRUM`` event
``stat_obs_tap``           Spectrum and histogram on the observation tap, with the             13 s
                           testbench path enabled (Wiener-Hammerstein PA, delay 175.25
                           samples, gain 0.9 at 25 degrees, 50 dB SNR), its valid following
                           the transmit gaps so that snapshots hold beats without tvalid, 37
                           dropped beats inside the histogram run, every bin of a run and
                           of the histogram, the CCDF against NumPy
``stat_apply_carriers``    Carrier count, ranges (one through bin 0, two overlapping) and      27 s
                           spectrum tap changed by applies under traffic between runs, each
                           run against the configuration at its snapshots
``stat_spectrum_clamp``    Full-scale DC saturates bin 0 at 2^32 - 1, 40-bit sums through      25 s
                           ``STAT_RESULT_HIGH``, wrapping and overlapping ranges, single-
                           snapshot runs, stop and start in one write, a write without
                           ``pstrb[0]``, refused and unmapped accesses, a meter window of 2^0
``stat_ccdf``              Two histogram runs on the output tap, refused bin reads and         31 s
                           writes while waiting and counting, the reference, the total while
                           counting and stopped, presets that saturate bin 0 and the total,
                           clear with a held start, the CCDF against NumPy
``stat_trip_stopped``      Three trips with adaptation stopped, one of them after a clear      26 s
                           under high power, status, events and ``irq``, recovery
``stat_counters_reset``    Counters under traffic, clears of some counters, presets that       20 s
                           saturate two counters with ``COUNTER_FULL``, a trip, a reset in
                           mid-traffic, a read and a command in the first cycle after a
                           reset, counting resumed after an apply
``stat_trip_capture``      A trip while a frozen-mode capture runs stops the capture           35 s
                           (``CAP_STOPPED``) and freezes with ``FREEZE_TRIP``, no capture
                           while tripped, the next capture after the clear is usable
``stat_trip_learn``        A trip during the learning pass of a learn-mode cycle stops both    40 s
                           engines, commits nothing and freezes, then recovers
``stat_drift_pa``          A PA gain and AM/PM step between captures freezes with              34 s
                           ``FREEZE_OVERRANGE``, the freeze counter follows the supervisor's,
                           the meters and spectrum keep the model's values
``stat_env_clamped``       Clamped-code counter with its source steady high (zero input below  5 s
                           the floor) and low (a half-scale tone): clear of bit 8 to the
                           source value, bits 7:0 and a bit 8 without ``pstrb[1]`` leaving
                           it, presets of 0x12345678 and 0x1000, a preset of 2^32 - 16
                           counted to the limit, 2^32 - 2 held with the source low and taken
                           to the limit by the next clamp, a preset of 2^32 - 1 without
                           ``COUNTER_FULL`` and one of 2^32 - 2 on a clamped edge with it
``stat_apply_window``      Meter window changed by applies in mid-window: 2^10 to 2^12 and     15 s
                           back, windows longer and shorter than 2^k samples, 2^1 taken as
                           2^2, and a change while the histogram waits for its reference
``stat_apply_trip``        Trip level lowered below the output power (trip, ramp and           15 s
                           ``irq``), raised above it while tripped (the flag stays until the
                           clear), and lowered in a quiet stretch (no trip until the power
                           returns)
``stat_apply_taps``        Histogram tap changed while counting and while waiting for its      10 s
                           reference, spectrum tap and carrier ranges changed while a run's
                           first or last snapshot fills and while its last snapshot is
                           transformed
``stat_apply_saturate``    A tone at 0.9 of full scale and the meter window lowered from 2^13  10 s
                           to 2^9 late in a window, so the window that holds the apply is 14
                           times 2^9 samples long and its mean about 2.8 times 2^32: the trip
                           sets for a level of 2^32 - 2 (ramp and ``irq``), never for the
                           reset level, and ``STAT_POWER`` reads 2^32 - 1 in both
``stat_apply_edge``        The first edge of use of an apply: the histogram tap moved next to  31 s
                           a transmit gap edge, where the input and the CFR output differ in
                           validity, and read back as ``STAT_HIST_TOTAL``, the meter window
                           raised from 2^2 to 2^10 and read as ``STAT_POWER``, and the trip
                           level lowered under windows of one group, whose trip edge the
                           ramp check holds to the gain in the dump
=========================  ==================================================================  ==========

The time of ``stat_apply_edge`` was measured on a development machine with
other simulations running, not in a CI run.

The learning-pass trip is placed in time by the stream. A first run
characterizes the PA and is stopped while its next capture waits in a
stretch of low power, a start at a known line then gives a capture at that
line, and the power step falls in the middle of the learning pass that
follows. The case polls the supervisor state before the step reaches the
output, so a pass that has not started fails the case.

The applies of ``stat_apply_window``, ``stat_apply_trip``,
``stat_apply_taps`` and ``stat_apply_saturate`` are timed from a closing
edge of the meters or from a publish. The case restarts the histogram and
polls for the counting state, which begins at a closing edge of the
histogram meter, the same edge as the output meter's, or polls
``STAT_SPECTRUM_COUNT``, and then waits a fixed number of cycles. Their
applies land clear of every closing edge, trip edge and snapshot start
within 64 cycles of the command, and their histogram tap changes fall inside
transmit gaps that empty the old and the new tap, so their reads do not
depend on the apply edge. ``stat_apply_edge`` places its applies where the
reads do depend on it. An apply edge one edge early or late changes its
histogram total by four, the sum of its first long window by one group, or
its trip edge and with it the start of the gain ramp.

The limits at 2^32 - 1 are reached through the presets of the counters and
of the histogram counts, which the Statistics section provides for this.
The meter's limit is reached by ``stat_apply_saturate``. Its generator
computes the least mean that a window of the planned stretch can have on the
model's output and fails when that mean is below 2^32.

Out-of-band estimate of a closed-loop case
------------------------------------------

``dv/tests/cases/stat_cases.py`` provides two functions for a closed-loop
case. ``oob_configure(case)`` writes the shadow statistics fields (the
observation tap by default, one carrier whose range is the 100 MHz carrier
widened by three bins on each side for the window's main lobe) and sets 16
snapshots per run. It must come before the case's own configuration apply.
``oob_measure(case, line, label)`` starts the spectrum engine at ``line``,
waits for one run, stops the engine and logs the carrier and out-of-band
powers. On the observation tap it also records the observation beats of the
run (``obsrecord``). It needs about 40,000 lines of steady output from
``line`` on, such as the windows before the cold start and after the final
stop of ``loop_learn_wh``. Both work with ``LoopCase`` and ``Case``.
``oob_configure`` adds the post-check ``stat_oob`` to the case's checks,
which must keep it. The check takes the tap, the carrier range and the
averages from the logged writes and the labels from the comments of the
command file, reads only the snapshot lines of the dump or of the record,
and prints the out-of-band to carrier power of each run.

The observation tap shows the PA output as the path delivers it, so its
out-of-band power falls as learning linearizes the PA, while that of the
block output rises by the predistorter's own spectral regrowth.
``loop_learn_wh`` measures it before the cold start and after the final
stop, and ``stat_oob_fall`` requires a fall of at least 10 dB. The
estimator sums every bin outside the widened carrier over 16 snapshots of
256 samples, where the path noise at 60 dB SNR and the CFR's own regrowth
set a floor that no predistorter lowers (-59.8 dB below the carrier for an
ideal PA, from the model of the path and the estimator on the same
stimulus, against -31.4 dB with the identity set). Its fall is therefore a
check that the block's own estimator sees learning work, and not the
adjacent-channel figure, whose 15 dB target the post-check ``loop_acpr``
measures.

Reference model
===============

The reference model is a NumPy package in ``dv/model/tdpd_model``. It is
written from the interface specification alone and is bit-exact for the
transmit path. It takes the transmit beats of a case, enters every beat
without ``tvalid`` as four zero samples, and forms the output beat that is
sampled 94 cycles after each input beat.

The unit testbenches of the actuator, the CFR, the alignment unit, the
statistics unit and the supervisor take their expected values from the same
package, so each datapath is modelled once. The unit-level entry points are
listed in the table below. They add the units' own edge offsets, ports and
windows to the package's arithmetic.

=======================  =====================================================
Unit                     Entry point
=======================  =====================================================
Actuator                 ``actuator.unit_run``, the gain ramp and the edges at
                         which a group takes its set, structure and gain
CFR                      ``cfrunit.CfrModel``, one call per edge
Alignment                ``align.AlignUnit`` with an apply placed in the
                         correlation, ``align.register_figures`` and
                         ``align.refine_steps``
Statistics               ``statunit.run_model`` over timed window accesses
Supervisor               ``supervisor.nmse_word`` and ``supervisor.References``,
                         which replay the verdict trace of the testbench
=======================  =====================================================

Coverage
--------

The model parts and their sources in the specification are listed below.

========================  ===========================================================
Part                      Content
========================  ===========================================================
Power table               Table of rows V_k, interpolation and shift of T_k, exactly
                          as the power table steps give them, with B = 21 for the
                          actuator and B = 17 for the engines
Actuator                  Gains G_q and C as exact integers of weight 2^-36,
                          rounding by 2^16 and 24-bit saturation of the gains,
                          output rounding, 16-bit saturation and the per-sample
                          saturation flag
Output gain               Rounded product with the 17-bit gain (unity in the cases)
CFR                       Half-band interpolator, over-threshold counts, peak
                          search, allocation to generators, cancellation weight,
                          pulse playback and subtraction, drain and apply edges,
                          reciprocal square root and hard clip
Coefficient banks         Active, shadow and last good bank, firmware swap, copy,
                          identity load at a structure change, write refusals
Float twin                Float64 GMP with the same 18-bit coefficients
PA characterization       Basis, model output, error, update, 38-bit working and
                          18-bit exported coefficients, clear of disabled slots at a
                          start, H and STEP writes, saturation flag and block sums
                          of the Estimation engines section (``pachar.py``)
Predistorter learning     Forward value, corrected error, Q, rho and R, S and B
                          sums, A', beta, regrouped eps with the update four
                          samples late, clamp of the working weights, write-back
                          values and block sums (``learn.py``)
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
and checks that the set linearizes the PA. It compares the CFR model with a
per-sample implementation of the peak cancellation in Python integers,
written again from the specification text, on six short streams of dense
peaks with gaps, random settings, random pulses and two applies each. It
then writes ideal dumps for cases with transitions and checks that
``check_case.py`` passes them and fails a dump with one group that mixes two
sets, a dump that switches back inside a window, and a dump off by one LSB,
and that the CFR post-check passes a drain of the specified length and fails
one that is 8 edges too long.

For the decimated observation the self-check captures OFDM at R = 2, 4 and 8,
at every observation phase and every value of D mod 4. The J written ADC
samples, E_obs and the overrange count must equal those of the full-rate
observation at the indices n_0 + jR, and n_0 must take every value from
-(4R - 1) to 0. Each of the three beat rules, a second beat in the window of
the first and an ADC at R = 2 must abort a capture at R = 4 with
``CAP_OBS_MISS`` at the edge of the fault, and beats outside the checked
edges must change nothing. On a noiseless observation q must be 65535 at the
lags of lane 0 and within 2 % of 1.0 at other lags, at every R, with exactly
B / R tuples observed. A stream at the path delay must reach an NMSE below
-40 dB. The stream is then run at the lag limits on buffers whose samples
outside the read ranges of the Alignment section are full scale, and its
tuples must not change. The observation words of the read schedule must hold
every sample that the stream uses, and no read may address a word at or
beyond L / (4R) + 1 of the observation or L / 4 of u and y. The figures of
the last run are given below.

=============================================  ==============================
Figure                                         Value
=============================================  ==============================
Power table error against float, T_1 to T_12   0.5 to 7.8 LSB of 2^-17 (B = 17)
                                               8.0 to 118.6 LSB of 2^-21 (B = 21)
Reciprocal square root relative error          -2.14e-5 to +2.30e-5
Actuator error, realistic set, 100 MHz         -86.1 dBc (target -70 dBc)
Actuator error, realistic set, 4 x 100 MHz     -86.1 dBc (target -70 dBc)
PA NMSE without and with the realistic set     -37.9 dB and -85.7 dB
=============================================  ==============================

The self-check is the test ``model_selftest`` of ``make test`` and of the
goal ``ci``. The checks of the model's neighbours run beside it as tests of
their own, listed in the table below. Each passes when its command exits
with 0 and leaves a result file like the other tests. ``make test`` and the
goal ``ci`` start these tests ahead of the design's tests, which do not wait
for them, because a failure fails the run either way and waiting would add
the self-check's minute to every run.

==========================  ==========================================================
Test                        Check
==========================  ==========================================================
``model_selftest``          ``python3 dv/model/selftest.py``, as described above
``twin_check``              ``python3 dv/model/run_twin.py --check``, the float twin's
                            self-checks (section "Float twin")
``regs_header``             ``python3 sw/gen_regs.py --check``, the register header
                            against the register map
``table_pow``               ``rtl/common/gen_pow_table.py`` writes the table again into
                            the test folder, which must equal ``tdpd_pow_table.sv``
                            byte for byte
``table_rsqrt``             The same for ``gen_rsqrt_table.py`` and
                            ``tdpd_rsqrt_table.sv``
``table_stat``              The same for ``rtl/stat/gen_stat_tables.py`` and
                            ``tdpd_stat_tables.sv``
``table_sup_log``           The same for ``rtl/sup/gen_sup_log_table.py`` and
                            ``tdpd_sup_log_table.sv``
``model_subnyquist_delay``  ``python3 dv/model/selftest_subnyquist.py --delay``, the
                            measured delay of a noiseless four-carrier OFDM observation
                            at L = 16K, W = 4096 within 3/64 sample of the path, as the
                            full-rate alignment cases check it, in one check per
                            decimation (``delay_r1``, ``delay_r2``, ``delay_r4`` and
                            ``delay_r8``)
``summary_waivers``         ``python3 dv/summary_waivers.py``, the verdicts of the test
                            summary on results and a known-issues list that it writes
                            into a temporary folder (section "Continuous integration")
==========================  ==========================================================

The checks ``delay_r4`` and ``delay_r8`` of ``model_subnyquist_delay`` fail,
where the worst delay is 4/64 sample off (``make selfcheck``), and they are
listed known issues. Each lag of the correlation sums only W / R products at
R > 1, and the refinement inherits the scatter of that shorter sum.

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
output of one of the sets of the case. The statistics cases mark their
trips and resets in the same way and judge those lines by their own checks,
so a statistics case that applies under traffic runs the search on the
windows of its applies and swaps only (``switches``).

Cases
-----

The datapath cases defined in ``dv/tests/cases`` are listed below. The
command ``python3 dv/model/make_case.py list`` prints every top-level case,
and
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
``swap_short``             Two sets written over APB and swapped twice under a
                           3000-line stream, short enough for the gate-level run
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
``sup_swap_reference``     Frozen mode with a best NMSE held: a swap with a cold
                           start in one write, and a swap and a start in two writes,
                           each followed by a baseline of the swapped-in set
``bank_swap_structure``    A firmware swap that completes at the apply edge of a
                           structure change, from reset (apply at edge 14, swap at
                           edge 16) and with sets loaded, and one edge after it.
                           Every swap takes effect after the identity load with no
                           refusal, with the bank status, both banks and the last
                           set on air with the new structure
``bank_swap_early``        The same with the swap one edge before the apply edge D,
                           which an empty apply less than 20 edges ahead delays
                           beyond X + 2. The swap takes effect first and the
                           identity load follows on the new roles
=========================  ==========================================================

Every stream carries random data on the beats without ``tvalid``, which the
block must take as zeros.
The cases that enable a CFR stage without being CFR cases leave the pulse
tables at their reset value of zero, so their stages count peaks and cancel
none. The structure is applied before a set is loaded,
because an apply that changes the structure puts the identity set on air.
No top-level case provokes the bank write refusals for a protected shadow
or for running adaptation (``PROTECTED`` and ``RUNNING`` in ``BANK_FLAGS``),
and ``unit_coef`` alone covers them.

Closed loop
===========

The closed-loop cases run adaptation at the top level with the observation
path of the testbench in the loop. They are defined in
``dv/tests/cases/loop_cases.py`` and post-checked by
``dv/model/tdpd_model/loopcheck.py``. Every case drives one continuous
100 MHz OFDM carrier (64QAM, -12 dBFS RMS, every beat valid) made of tiled
segments of 2^18 lines, programs the mode through the shadow registers and
one apply, writes the step exponents while adaptation is stopped, and starts
with the cold start command. The common settings are listed below.

===========================  ==================================================
Setting                      Value
===========================  ==================================================
CFR                          Both stages enabled with zero pulse tables
                             (the reset value, counting only), hard clip at
                             9 dB above the RMS (``CLIP_LEVEL`` 23198)
Observation path             175.25 samples of delay, gain 1, SNR 60 dB against
                             -12 dBFS, 14-bit ADC
Capture and alignment        ``CAP_LOOP_DELAY`` 260, ``CAP_POWER_LOW`` 0,
                             ``ALIGN_NORM`` 1.0
Capture length               16K (B = 15,856), 4K in ``loop_unusable``
Verdict                      Divergence margin 1 dB, recheck margin 6 dB,
                             acceptance level -48 dB in the learn cases (the
                             reset value elsewhere)
===========================  ==================================================

The clip level is a reading of the CFR section, which gives no setting for
the loop. A hard clip at 7.5 dB puts the adjacent-channel power of the
actuator input itself at -42.9 dBc, and at 9 dB at -53.3 dBc, so only the
higher level leaves room to show a 15 dB improvement at the PA output.

The cases are listed in the table below. The register checks are masked
compares in the command file, because the testbench returns no read data. A
threshold on an NMSE word is therefore a range aligned to a power of two in
units of 1/256 dB, for example [-64, -32) dB, and a bound on a 48-bit sum is
a set of upper bits that must be zero.

=======================  =============================================================
Case                     Checks
=======================  =============================================================
``loop_char_arctan``     Characterize only, arctangent PA, P_pa 13, M_pa 0, all steps
                         2^-3. ``PA_READY`` with ``SUP_PA_NMSE_LIMIT`` at -32 dB within
                         three capture cycles (``SUP_CYCLES`` at most 3 after the
                         stop), ``SUP_PA_NMSE`` in [-64, -32) dB, E_err and E_ref of
                         the PA window (``loop_pa_energy``), no saturation, freeze,
                         timeout, commit or rollback, and every output line equal to
                         the model
``loop_char_wh``         The same with the Wiener-Hammerstein PA, P_pa 13, M_pa 3
``loop_unusable``        Characterize only. Dead path with zeros (``FREEZE_LOW_POWER``),
                         gain 3 (``FREEZE_OVERRANGE``), dead path with tvalid low
                         (``FREEZE_ABORT``) and gain 0.01 (``FREEZE_LOW_POWER``), each
                         set during a PA pass. For each the case checks the reason,
                         the frozen event, a retry after ``SUP_RETRY_INTERVAL`` that
                         fails again without a PA pass, and the first usable capture
                         after the path returns, which clears the freeze and runs a
                         PA pass. Every output line is compared
``loop_timeout``         Characterize only at a 4K capture with ``SUP_PASS_TIMEOUT`` at
                         zero. The first PA pass expires at once and freezes with
                         ``FREEZE_ABORT``, unit code 2 or 3 and the timeout and frozen
                         events. The retry expires again. With a bound of 2^20 the
                         next cycle runs its PA pass and clears the freeze. Every
                         output line is compared
``loop_learn_wh``        Learn from a cold start, order 13 and memory 3 for the
                         actuator and the PA model, steps 2^-4 for order 0 and 2^-3
                         above, correlation window 4096 samples. After 34 commits (539,104 updates, the first count of
                         whole blocks at or above 2^19) and the verification of the
                         last one, adaptation is stopped in the pass that follows the
                         verdict and a window of 2^16 lines is measured.
                         ``SUP_COMMITS`` must then read 34, ``SUP_ROLLBACKS`` below 8,
                         with no timeout or freeze. The statistics spectrum of the
                         observation tap is read before the cold start and after the
                         stop (``stat_oob``, ``stat_oob_fall``)
``loop_learn_cfr``       As ``loop_learn_wh``, with both CFR stages cancelling peaks
                         with the pulse, thresholds, generators and clip of
                         ``cfr_papr_100m``, so the adjacent-channel figure is
                         measured with CFR on. The float twin takes its input
                         through the bit-exact CFR model with the same settings
``loop_learn_et``        As ``loop_learn_cfr`` on the envelope-tracking plant, with
                         the PA supplied from ``m_axis_env`` ("Learning on a tracked
                         supply")
``loop_pa_step``         Learn as above, rollback limit 0. After six commits the PA
                         gain steps by -1 dB and its phase by 20 degrees. A rollback
                         event and then an accepted event must follow. Adaptation is
                         stopped in the pass after the acceptance, and the final
                         window is measured against the stepped PA
``loop_diverge``         Learn as above with the window of 4096 samples and rollback
                         limit 0. After three commits, while a learning pass runs on
                         a capture taken before, the PA gain steps by -1 dB and its
                         phase by 20 degrees. The committed set must be rolled back
                         by the first capture after the step: ``VERIFY_PENDING``
                         must fall within one evaluate pass and 2,000 cycles of the
                         start of that capture's evaluate pass, far shorter than a
                         recheck's further capture and evaluate pass, with the
                         rollback event set, the acceptance event clear and
                         ``RECHECK`` low
=======================  =============================================================

Expected lines cover the whole stream of a characterize-only case, because
the active set stays the identity set. A learn case compares the lines up to
2 B lines after the cold start, before which no commit can take effect (a
characterization pass and a learning pass each take at least one cycle per
tuple). Its later lines are judged by the post-checks below.

==================  ========================================================================
Check               Pass condition
==================  ========================================================================
``loop_clean``      Every dump line of the stream is known, well formed and valid
``loop_nmse``       The dump of the final window, passed through the float64 PA model of
                    the testbench, has an NMSE against G u of -40 dB or better
``loop_twin``       The NMSE of ``loop_nmse`` is within 1.5 dB of that of the float twin
                    run with the same structure, steps, CFR, RMS, SNR, block, PA limit,
                    divergence margin, rollback limit and number of updates, with its
                    bank rounded to 18 bits, measured the same way over 17 fresh blocks
                    (at least the 2^18 samples of the window)
``loop_acpr``       The worse adjacent 100 MHz channel against the carrier at the PA
                    output, from SciPy Welch (Hann, 4096 points), improves by at least
                    15 dB from the window before the cold start to the final window
``loop_pa_energy``  E_err of the last PA block is below 0.8 times the least E_ref of the
                    float model's blocks times the PA NMSE limit, and E_ref is at least
                    0.8 times that least value, so the PA NMSE is below the limit from
                    the window alone
``loop_recovery``   The final window after the PA step has an NMSE against G u of -30 dB
                    or better, with the G of the PA before the step
==================  ========================================================================

The NMSE against G u is that of the thesis "An FPGA Implementation of
Adaptive Linearization of Power Amplifiers" (Chapter 1), the sum of
\|d - G u\|^2 over the sum of \|G u\|^2, where d is the PA output with
the predistorter running and u the actuator input. G is the ideal gain of
the plant model, 15 for the Wiener-Hammerstein PA and the tracked PA and 10
for the arctangent PA, and it is real, as the thesis gives it (Chapter 3).
Nothing else is fitted, neither a delay nor the magnitude or phase of G. A
phase of G u is therefore a fit and not a term of the definition. The
alignment unit replaces the phase of ``ALIGN_NORM`` by the phase that it
measures at its first correlation, and the loop learns toward G u turned
by that phase and delayed by the residual error of the delay that it
measures.

For diagnosis, each message also gives the NMSE with the phase of G fitted,
with G fitted in magnitude and phase, and with the phase and a delay of u
fitted, together with the fitted phase, gain and delay. The delay is
searched over plus or minus one sample in 1/64 and then 1/1024 sample with
the observation path's interpolator, and the ends of each block are left
out. A delay of 1/64 sample alone limits the NMSE of a 100 MHz carrier to
about -54 dB, and one of 3/64 to about -45 dB.

A learn case needs ``+max_cycles`` from ``max_cycles`` of its ``case.json``
(about 21.3 million cycles for ``loop_learn_wh``), because the default
watchdog of 2,000,000 cycles ends it early. The case sets
``SUP_PASS_TIMEOUT`` to 1.25 times the longer engine pass at B = 15,856,
which is the learning pass of 24 cycles per sample over B + 11 periods plus
the write-back (380,970 cycles, against 364,699 for a characterization
pass). Its cycle budget allows three characterization passes, six rollbacks
with a further pass each, and 34 learn cycles. The stream of
``loop_learn_wh`` is 19.9 million lines long.

The figures of the last run are given below.

=======================  ===============================================================
Case                     Figure
=======================  ===============================================================
``loop_char_arctan``     Passes. Float LMS PA NMSE per block -20.8, -34.3 and -37.9 dB
``loop_char_wh``         Passes. Float LMS PA NMSE per block -25.5, -38.1 and -40.3 dB
``loop_unusable``        Passes, in 1.47 million cycles
``loop_learn_wh``        Fails ``loop_twin``, a listed known issue. All 34 commits fit
                         the budget, in 39 capture cycles with 1 rollback and no
                         recheck. The window after the stop is at -44.87 dB against
                         G u, and the float twin at -56.80 dB after 539,104 updates
                         with no rollback, 11.93 dB apart. The ACPR improves from
                         -33.21 to -48.58 dBc (15.37 dB), and the out-of-band
                         estimate of the observation tap falls by 23.94 dB
``loop_learn_cfr``       Fails ``loop_twin``, a listed known issue. All 34 commits fit
                         the budget, in 41 capture cycles with 1 rollback and 2
                         rechecks. -44.68 dB against G u, 12.48 dB from the twin
                         (-57.16 dB, 1 rollback). The ACPR improves from -33.50 to
                         -49.75 dBc (16.25 dB), and the out-of-band estimate falls
                         by 23.27 dB
``loop_pa_step``         Passes. -13.86 dB against G u before learning, -33.08 dB
                         after the step and the resumed learning (-33.11 dB with the
                         phase of G fitted, +0.10 degrees)
``loop_diverge``         Passes. The set committed across the step is rolled back by
                         its first verifying capture, with no recheck. 8 capture
                         cycles, 3 sets accepted, 1 rollback (11 minutes). A copy of
                         the case without the PA step fails at the read of the
                         rollback event, because the set is accepted
=======================  ===============================================================

The figures are those of the make targets ``$(BUILD)/test/NAME/result``.
``loop_learn_wh`` and ``loop_learn_cfr`` were simulated in 28 and 30
minutes, beside the other two closed loops on the shared machine.
The figures of the closed loops against G u and their diagnosis are listed
below, all in dB. The block's residual delay is -0.046 sample in both
cases, against +0.002 and +0.001 sample for the twins.

======================  ==========  ==========  ==========  ==============  ==============
Case                    Block       Twin        Difference  Block, phase    Block and
                                                            fitted          twin, phase
                                                                            and delay
                                                                            fitted
======================  ==========  ==========  ==========  ==============  ==============
``loop_learn_wh``       -44.87      -56.80      11.93       -44.90          -57.27, -57.25
``loop_learn_cfr``      -44.68      -57.16      12.48       -44.88          -57.50, -57.80
======================  ==========  ==========  ==========  ==============  ==============

Both blocks meet -40 dB and miss the twin. The block learns toward G u
delayed by the residual error of the delay that its alignment measures,
which alone limits a 100 MHz carrier to about -45 dB, while the twin's
observation has its delay exactly. The phase that the alignment adopts,
+0.03 and +0.07 degrees, costs 0.03 and 0.20 dB.

The capture cycles, acceptances, rollbacks and rechecks are read from the
counters that the cases log after the stop. The rollbacks and rechecks of
the block and of the float twin of each case's check are listed below.

======================  ============================  ============================
Case                    Block                         Twin
======================  ============================  ============================
``loop_learn_wh``       1 rollback, no recheck        No rollback, no recheck
``loop_learn_cfr``      1 rollback, 2 rechecks        1 rollback, no recheck
``learn_arctan``        No rollback, 1 recheck        No rollback, 1 recheck
======================  ============================  ============================

Learning on a tracked supply
----------------------------

The case ``loop_learn_et`` runs the loop of ``loop_learn_cfr`` on an
envelope-tracking (ET) plant, in which the PA takes its supply from
``m_axis_env`` through a modulator model. The block learns the PA as it
runs on a supply that follows u, as the specification sets out
(Envelope-tracking supply output).

The plant is placed between the block outputs and the observation path.
Code c of lane l of a supply beat is the supply of sample l of the transmit
beat that leaves with it. The modulator turns the code into
Vdd = Vmin + (Vmax - Vmin) c / 65535, passes it through one pole,
x(n) = a x(n - 1) + (1 - a) Vdd(n) with a = exp(-2 pi B / 1474.56 MHz), and
delays it by a whole number of samples and a fraction by linear
interpolation. The PA is the Wiener-Hammerstein PA whose arctangent
nonlinearity takes the supply s = Vdd / Vnom of each sample,
d = s N(w / s) exp(j theta (1 - s)), with N the nonlinearity of the thesis
and w the output of H(z). Its saturation amplitude therefore scales with
the supply, its compression and AM/PM follow \|w\| / s, and its phase turns
with the supply as well. At Vnom it is the Wiener-Hammerstein PA, and its
small-signal gain and G = 15 do not depend on the supply. The parameters
are listed in the table below.

===========================  ==================================================
Parameter                    Value
===========================  ==================================================
Modulator range              Vmin 5 V at code 0, Vmax 30 V at code 0xFFFF
Modulator bandwidth          B = 150 MHz (a = 0.528), group delay 1.117 samples
Modulator delay              3.375 samples, 4.492 samples in all
PA nominal supply            Vnom = 30 V
Supply phase                 theta = 30 degrees per unit of s below one
Shaping table (bank 1)       Vdd = min(30 V, sqrt(12^2 + (30^2 - 12^2)
                             (\|u\| / 1.1 L)^2) V), L the clip level of
                             ``cfr_papr_100m`` (19,519, \|u\| 0.596), sampled
                             at \|u\| = i / 64 and joined linearly. Code
                             18,350 (12 V) at zero, 59,577 (27.73 V) at L
``ENV_FLOOR``                18,350, the table's value at zero
``ENV_CEILING``              0xFFFF (reset value)
``ENV_FIR0`` to ``7``        Reset values, so the filter passes the shaped envelope
``ENV_DELAY``                -280 (the supply leads by 4.375 samples)
===========================  ==================================================

``ENV_DELAY`` compensates the modulator. Its low-frequency delay of 4.492
samples, less the 0.114 samples of H(z) ahead of the nonlinearity, is 4.378
samples, rounded to 1/64 sample. The supply of the table stays below 30 V
up to the clip level, so the PA is compressed along the whole tracking
curve. With the low-frequency gains of H(z) and G(z), its gain along the
curve lies 0.4 dB below the small-signal gain at \|u\| = 0.1 and 3.5 dB
below it at the clip level, where the supply is 27.73 V. There the PA
delivers the output of G u at \|y\| = 0.571, and the largest output it can
deliver within the 16-bit range is 0.812, 2.7 dB more, so it stays short of
hard saturation.

The case writes the table into bank 1, which reset leaves writable, selects
it in ``ENV_BANK``, enables ET and applies these settings with the mode
fields of ``loop_learn_cfr``, and reads the active values back. The float
twin of the check runs the same plant with the float envelope path of the
specification on the clip input of its own stimulus. The other settings
and the budget of three characterization passes, six rollbacks and 34 learn
cycles are those of ``loop_learn_cfr``. The stop after the 34th commit
allows for one recheck of it, which the float twin makes on this plant, so
the stream is one verifying cycle (103,884 lines) longer, 21,780,311 lines
in all. The case also differs in the steps of the learning engine,
2^-4 for order 0, 2^-3 for order 1 and 2^-2 above. The PA model is fitted
along the tracking curve, and in the compressed segments it is steeper
than the slope that a weight change meets at a fixed supply, so each pass
corrects less than the model predicts (the architecture, "Learning on a
tracked supply"). The raise of orders 2 and up was chosen with the float
twin, whose runs are listed in the table below. The PA
characterization engine keeps 2^-4 and 2^-3.

In addition to the checks of ``loop_learn_cfr``, the supply stream of the
first 100,248 lines (the lines compared with the expect file) must equal the
bit-exact envelope model (``env_expect``), and the post-checks compute the
PA output from the dumped transmit output and the codes that ``envrecord``
logged for both measurement windows and their 256 lines of pre-roll. A
window without every code fails. The targets are those of the closed
loop: NMSE against G u of -40 dB or better, with G = 15 and nothing
fitted, within 1.5 dB of the float twin, and an adjacent-channel
improvement of 15 dB or more.

The post-checks take the plant from ``dv/model/tdpd_model/etplant.py``, so
the unit test ``unit_et_plant`` holds the testbench's modulator and tracked
PA to it. It drives 20,000 samples of codes that hold, jump, ramp and drop
``tvalid``, with PA input up to full scale, and passes when every output is
within 1e-9 of the model. Its make target
``$(BUILD)/test/unit_et_plant/result`` measured a largest difference of
5.1e-16.

The float twin runs on the ET plant with ``run_twin.py --pa et`` and
the options ``--peak-cancellation --round-bank --accept-level -48
--pa-limit -25 --rollback-limit 4 --pa-steps 4,3,3,3,3,3,3,3,3,3,3,3,3
--acpr``. The runs are listed below, each with its learning steps. The
NMSE is of the final set over four fresh blocks with the phase and delay
of G u not fitted, and the adjacent-channel figure is measured at the PA
output on 17 fresh blocks, the same ones for the identity set and the final
set, against -49.7 to -50.7 dBc of the actuator input on those blocks.

======================  =====================  ========  ==========  =============
Seed (stimulus, path)   Learning steps         NMSE      Rollbacks   ACPR
======================  =====================  ========  ==========  =============
18, 18                  4, 3, then 2           -49.14    3           -31.84 to
                                                                     -49.09 dBc
18, 18                  4, then 3              -47.13    3           -31.89 to
                                                                     -49.59 dBc
1, 1001                 4, 3, then 2           -47.84    5           -31.91 to
                                                                     -49.03 dBc
1, 1001                 4, then 3              -46.88    4           -31.91 to
                                                                     -48.51 dBc
1, 1001                 4, then 2              -47.44    6           -31.92 to
                                                                     -49.07 dBc
1, 1001                 3, then 2              -46.55    11          -31.89 to
                                                                     -49.22 dBc
======================  =====================  ========  ==========  =============

The raise of orders 2 and up ends 1 to 2 dB better than the steps of the
other learn cases. Raising order 1 as well, or every order, adds
rollbacks and ends worse.

The figures of ``loop_learn_et`` are listed in the table below. They come
from its make target ``$(BUILD)/test/loop_learn_et/result``, which fails
``loop_nmse`` and ``loop_twin`` as listed known issues and was simulated in
28 minutes beside the other three closed loops.

======================================  ====================================================
Figure                                  Value
======================================  ====================================================
Supply stream                           100,248 lines equal to the bit-exact model
Capture cycles to the stop              50, with 30 sets accepted, 4 rollbacks and 6
                                        rechecks. The float twin of the check rolled back 3
                                        times
NMSE against G u                        -12.03 dB. The float twin gives -49.14 dB, 37.11 dB
                                        apart
Diagnosis, phase of G fitted            -36.10 dB at +14.35 degrees. The twin gives -49.15 dB
                                        at 0.00 degrees
Diagnosis, phase and delay fitted       -48.85 dB at a delay of -0.126 sample. The twin
                                        gives -49.17 dB at -0.002 sample, 0.32 dB apart
Adjacent-channel power at the PA        -31.79 dBc before learning and -48.83 dBc after,
output                                  an improvement of 17.03 dB. The CFR output is at
                                        -50.48 dBc
Out-of-band estimate of the             -31.01 dB before learning and -51.81 dB after, a
observation tap                         fall of 20.81 dB
======================================  ====================================================

The block misses both NMSE targets. The alignment adopts the phase of the
observation that it measures at its first correlation, and through the
tracked PA, whose phase turns with the supply, that phase is +14.35
degrees. G is real, so the loop learns toward G u turned by 14.35 degrees,
which limits the NMSE to about -12 dB. The twin has no phase measurement
and learns the turn away. Without the turn the residual delay of -0.126
sample limits the block to about -36 dB.

Capture scatter and case settings
---------------------------------

The system NMSE of one capture scatters around the NMSE of the set on air,
and the verdict and alignment settings of the closed-loop cases follow from
that scatter. The figures below were measured with the float twin and the
bit-exact models at the settings of the cases. The measurement chain is the
testbench path model followed by the bit-exact alignment model
(``run_scatter.py``, or ``run_twin.py --aligned-path``).

==========================================  =====================================
Figure                                      Value
==========================================  =====================================
System NMSE of a converged set over 40      2.11 dB with peak cancellation
captures through the chain, standard        (-55.85 to -46.87 dB), 2.15 dB with
deviation                                   the clip only (-55.99 to -47.40 dB)
The same with the twin's exact alignment,   0.71 dB
peak cancellation on
Cost of a fractional delay one step         2.5 to 4 dB, about 45 % of the
(1/64 sample) off                           variance of the chain
Scatter of the captures at the right step   1.6 dB
Block power of the 40 captures, standard    About 0.12 dB
deviation
==========================================  =====================================

The scatter comes from the alignment and not from the trigger or the peak
cancellation. With ``CAP_POWER_LOW`` at 0 and ``CAP_POWER_HIGH`` at its
reset value the first power window always triggers. The case settings and
their reasons are listed below.

===========================  ============  ==================================================
Setting                      Value         Reason
===========================  ============  ==================================================
Correlation window           4096 samples  The fraction of the captures of a converged set
                                           ranges over 15 to 17 (1/64 sample, path at 16/64)
                                           at 4096 samples, against 13 to 17 at 2048
``ALIGN_DELAY_SHIFT``        0 (reset)     A held delay pulls the learning toward the delay
                                           of the first captures after the cold start,
                                           which are aligned through the unlinearized PA
                                           and are about a fifth of a sample off. At a
                                           window of 2048 samples, shifts of 1, 2, 4 and 15
                                           ended at -50.61 to -52.30 dB with the delay
                                           fitted, against -55.13 dB at shift 0
``SUP_DIVERGENCE_MARGIN``    1 dB          Below the least margin that the Supervisor
                                           section recommends, three times the scatter of
                                           about 2.1 dB. The acceptance level and the
                                           recheck keep good sets on air instead
``SUP_ACCEPT_LEVEL``         -48 dB        5 of 80 chain captures of a converged set read
                                           worse (at most -46.87 dB), while a PA step or a
                                           diverged set reads far above it
                                           (``loop_diverge``)
``SUP_RECHECK_MARGIN``       6 dB (reset)  Larger than the cost of a one-step fraction error
===========================  ============  ==================================================

The chain also limits the margin of the comparison with the twin. On
observation seeds 16 to 18 with peak cancellation, the twin with the chain
in its loop ended 0.38 to 2.21 dB worse than the twin with exact alignment,
with the phase and delay fitted (-55.59, -56.24 and -57.42 dB against
-57.80 dB). The chain alone can therefore take the block beyond the 1.5 dB
of ``loop_twin`` on some seeds.

Learning through mode changes
-----------------------------

The cases of ``dv/tests/cases/learn_modes.py`` run learning while the
configuration, the input and the observation path change. They use the
settings of the closed-loop cases with a 4K capture (B = 3,568), a
correlation window of 1,024 and the Wiener-Hammerstein PA, unless the table
says otherwise. Steps are 2^-4 for order 0, 2^-3 above and 2^-4 for cross
terms. Every pass is bounded at 48 cycles per sample, and the streams are
sized at 24 cycles per sample with a margin of 1.5. They are post-checked by
``dv/model/tdpd_model/learncheck.py``. The system NMSE bands come from the
float twin at these settings, which measures the identity set at about
-14 dB and reaches -37 dB with its first commit.

======================  ==============================================================
Case                    Checks
======================  ==============================================================
``learn_mode_changes``  Order and memory 13/3 to 7/2 to 13/3, two lagging and two
                        leading cross terms on and off, all applied under traffic
                        while learning. Each apply must take effect within two cycle
                        bounds, leave a verified set with the baseline pending and
                        the PA model not ready, and for a structure change the
                        identity set with no NMSE known. The system NMSE must then
                        read in [-16, -8) dB, a set must be accepted and the NMSE
                        must reach [-64, -32) dB. A stop, halved steps and a start
                        resume learning from the set on air. Learn to frozen gives
                        three cycles with no PA pass and no acceptance, frozen to
                        learn accepts again, and learn to characterize-only runs PA
                        passes with no acceptance. No freeze or timeout, fewer than
                        eight rollbacks
``learn_zero_tone``     Zero input and then a tone of full scale (clipped to
                        ``CLIP_LEVEL``) for three retry periods each, while learning.
                        Zero input must freeze with ``FREEZE_LOW_POWER``, the tone with
                        ``FREEZE_OVERRANGE`` or ``FREEZE_ALIGN``, each with a verified
                        set, no PA pass and no acceptance. After each the freeze
                        clears, the NMSE is back in [-64, -32) dB and a set is
                        accepted. Fewer than eight rollbacks and no timeout
``learn_obs_faults``    A dead path and then a path gain of 3, each set when a
                        committed set awaits verification. Each must roll the set
                        back (rolled-back event) and then freeze with
                        ``FREEZE_LOW_POWER`` or ``FREEZE_OVERRANGE``, with the last good
                        bank active. After the path returns the freeze clears, a set
                        is accepted and the NMSE is back in [-64, -32) dB
``learn_arctan``        Arctangent PA, G = 10, order 13 and memory 0 for the
                        actuator and the PA model, 16K capture, window 2,048. Five
                        commits (79,280 updates) from a cold start, then a stop
                        after the verification and a window of 2^16 lines
``learn_set_change``    A cold start to the first commit and its acceptance, then the
                        second commit, kept on air for 5,000 cycles and stopped before
                        its verification, so the stop rolls it back. Both banks must
                        be marked as learned, and both are read back in full through
                        the bank window while adaptation is stopped
``learn_limit_stop``    Rollback limit 1. A dead path while the first commit awaits
                        verification rolls it back and stops learning with
                        ``FREEZE_ROLLBACKS``, the rolled-back and learning-stopped
                        events, one rollback and one consecutive rollback, and the
                        last good bank active. A start with the path restored clears
                        the reason and runs a PA pass
======================  ==============================================================

The post-checks of these cases are listed below.

==================  ========================================================================
Check               Pass condition
==================  ========================================================================
``learn_identity``  The dump holds at least one span per structure change, and one from
                    the cold start at line 0, in which every output line equals the
                    actuator input of the model exactly (the identity set in any
                    structure, 94 cycles after the input), each at least 29,333 lines
                    long (two thirds of the least time to the first commit). At the
                    edges of every such span, no group has some lanes of magnitude
                    4,096 or more equal to the input and others not, which would be a
                    group formed from two sets
``learn_twin``      The final window has an NMSE against G u of -30 dB or better, with
                    G = 10 and nothing fitted as in "Closed loop", and within 1.5 dB of
                    that of the float twin with the same structure, steps, block,
                    clip, RMS, SNR, PA limit, margin, rollback limit and number of
                    updates
``learn_sets``      Every output line equals, in all four lanes, the model's output of
                    the identity set, then of the active bank's set, then of the
                    shadow's, then of the active bank's again, as read back, each
                    switch at the first line that only the next set explains. A line
                    that neither the set on air nor the next one explains (a group
                    formed from two sets) fails the check, as does a set never seen
==================  ========================================================================

The figures of the last run are given below. The run times are wall-clock
times of one ``make`` target each, with three cases in parallel on a shared
machine.

======================  ============  ===========  ==============================================
Case                    Lines         Run time     Result
======================  ============  ===========  ==============================================
``learn_mode_changes``  4,790,643     5.7 min      Passes. Identity spans from lines 0, 542,960,
                                                   860,614, 1,185,446 and 1,531,716, no mixed
                                                   group
``learn_zero_tone``     2,547,457     4.3 min      Passes
``learn_obs_faults``    1,927,159     3.9 min      Passes
``learn_arctan``        5,869,238     5.6 min      Fails ``learn_twin``, a listed known
                                                   issue. -23.06 dB against G u, float
                                                   twin -34.97 dB after 79,280 updates,
                                                   11.92 dB apart. With the phase of G
                                                   fitted the block is at -34.64 dB
                                                   (+3.90 degrees, the phase that the
                                                   alignment adopts at its first
                                                   correlation). No rollback and one
                                                   recheck in the block and in the twin
``learn_set_change``    610,086       1.5 min      Passes. Switches at lines 429,457 (identity
                                                   to the first set), 538,994 (to the second)
                                                   and 544,025 (back to the first), every lane
                                                   of the 256 lines before each switch telling
                                                   the two sets apart
======================  ============  ===========  ==============================================

Float twin
----------

The float twin runs the adaptation loop in float64 and is the reference for
the convergence target. On the Wiener-Hammerstein PA at order 13 and memory
3, the NMSE against G u must reach -40 dB or better after 2^19 learning
updates from a cold start, and the block must come within 1.5 dB of the
twin with the same settings. The loop is ``dv/model/tdpd_model/twin.py``,
the PA models and the observation path are ``dv/model/tdpd_model/plant.py``,
and ``python3 dv/model/run_twin.py`` runs the loop from a cold start with
fixed seeds and prints the NMSE of every capture cycle and the final figure.
A run takes about 30 seconds.

Each capture cycle takes the next B = 15,856 samples of the stimulus,
passes them through the float GMP with the active set (saturated to the
16-bit range per component), the PA and the observation path, and forms the
system NMSE sum \|u - z\|^2 / sum \|u\|^2 as the evaluate pass does. The
twin also forms the NMSE against the noiseless PA output divided by G, the
definition of the thesis "An FPGA Implementation of Adaptive
Linearization of Power Amplifiers" (Chapter 1), and reports that figure as the
result. A warm-up of 64 samples ahead of every block settles the PA filters
and the actuator memory and is then dropped. The delay of the observation
is known, so no alignment is modelled. The option ``--fraction-errors``
instead shifts the observation of each capture by an error in 1/64 sample
drawn from a list, through a Kaiser-windowed sinc of 65 taps.

The supervisor is modelled as the Supervisor section gives it: a baseline
after the cold start, characterize-only cycles until the PA-model NMSE is
below ``SUP_PA_NMSE_LIMIT`` (-25 dB) without saturation, then learn cycles
in which both engines take every tuple of the block in lockstep, a commit
after every learn pass, and verification of the committed set by the next
capture against the verdict level and the best accepted NMSE with the
divergence margin (1 dB), the acceptance level and the recheck of a doubtful
set (6 dB), with rollback, re-characterization and a new baseline when it
fails. A set held for a recheck is judged again by the next capture, with no
engine pass in between. The twin counts B updates for every committed learn
pass and ends with the capture that verifies the commit that brings the
count to 2^19 or more, that is 34 commits and 539,104 updates. The set on
air after that verdict is the final set, and the NMSE of that capture is the
final figure. The option ``--verdict best`` judges against the best accepted
NMSE alone, ``--round-working`` starts every learning block from the 18-bit
set, and ``--spread N`` measures the final set on N further captures.
``--recheck`` and ``--accept-level`` set the recheck margin (6 dB unless
given, 0 for none) and the acceptance level (-128 dB unless given).
``--peak-cancellation`` takes the stimulus through both CFR stages and the
clip of ``cfr_papr_100m`` instead of the clip alone.

The option ``--aligned-path`` replaces the known delay by the block's own
measurement chain. Every capture of 16K samples then passes through the
testbench path model (175.25 samples of delay, 60 dB SNR, 14-bit ADC) and
the bit-exact alignment model, one unit that keeps its holds from capture
to capture, and the learning pass and the verdict take the unit's
interpolated observation and evaluate sums, as in the block. The run also
reports the final set with the phase and delay fitted over 17 fresh blocks,
as the diagnosis of ``loop_twin`` gives it, and the refined delays of its
captures.
``python3 dv/model/run_scatter.py`` learns a set with the twin and measures
it on 40 fresh captures through the same chain, each with its fraction
error, system NMSE, block power and peak.

Both engines follow the Estimation engines section in float64. The PA
characterization engine runs the strict LMS h <- h + 2^-k e phi*(y_c) with
the a priori error. The learning engine takes a snapshot of h at the start
of the pass, recomputes y_w with its current weights, forms the corrected
error, the A and B sums and beta_r, and applies w <- w + mu eps(m)
phi*(u)(m) under the order of operations of that section, so y_w(n) uses
exactly the updates eps(m) with m <= n - M_pa - 5 and the partial sums of
the last M_pa samples are applied at the end of the block. Inside a block
the samples before sample 0 are zero. The rounding and saturation of the
fixed-point engines are not modelled, apart from the 16-bit saturation of
y_w and of the actuator output. The option ``--check`` checks the twin
against itself, and the checks are listed below.

==============================  ==========================================================
Check                           Pass condition
==============================  ==========================================================
Wiener-Hammerstein PA           The vectorized PA equals the difference equations 3.2
                                and 3.3 of the thesis within 1e-12, across two calls
Path model                      Both PAs equal those of ``obs.py`` within 1e-12
Arctangent PA                   The small-signal gain is gamma_1 zeta_1 + gamma_2 zeta_2
Gradient                        With a step of 2^-28, the weight change of one block of
                                40 samples is the negative gradient of
                                sum \|u - h(GMP_w(u))\|^2 by central differences, within
                                1e-5, in the regrouped and in the direct form
Schedule                        200 samples with steps of 2^-3 give the same weights as
                                the loop of the Order of operations written out term by
                                term, within 1e-12, and 200 updates
PA characterization             A memory polynomial of order 3 and memory 1 is identified
                                from white input to an NMSE below -60 dB
Tracked PA                      At its nominal supply it equals the Wiener-Hammerstein
                                PA within 1e-12, across two calls, and at 0.4 of it the
                                small-signal gain is that of the arctangent PA turned by
                                0.6 theta
Modulator                       The vectorized modulator equals its difference
                                equations within 1e-9 V, across two calls
Shaping table                   The codes at the segment starts hold the tracking curve
                                within half a code
==============================  ==========================================================

Plant
~~~~~

The PA models of the twin are listed below. They are written apart from
the testbench path model ``obs.py`` and agree with it within 1e-12.

==================  ==============================================================  =====
PA                  Model                                                           G
==================  ==============================================================  =====
Arctangent          d = (gamma_1 atan(zeta_1 \|y\|) + gamma_2 atan(zeta_2 \|y\|))   10
                    exp(j arg y) with gamma_1 = 8.00335 - j4.61157,
                    gamma_2 = -3.77167 + j12.03758, zeta_1 = 2.26895 and
                    zeta_2 = 0.8234
Wiener-Hammerstein  H(z) = (1/1.5)(1 + 0.25 z^-2)/(1 + 0.4 z^-1), the               15
                    arctangent nonlinearity, G(z) = (1/0.52)(1 - 0.1 z^-1)/
                    (1 - 0.2 z^-1)
Drifting            The Wiener-Hammerstein PA whose output, from a chosen           15
                    sample on, is scaled by -1 dB and turned by 20 degrees
                    plus 10 degrees times \|y\|^2
ET                  The Wiener-Hammerstein PA on the supply of the float            15
                    envelope path and the modulator ("Learning on a tracked
                    supply")
==================  ==============================================================  =====

The observation is the PA output divided by G, plus complex white Gaussian
noise at an SNR of 60 dB against the nominal power of G u, rounded half up
to 14 bits and clamped at full scale.

Settings
~~~~~~~~

The stimulus is the 100 MHz carrier of ``ofdm.nr_ofdm`` (3,276 subcarriers
of 64QAM at 30 kHz) at -12 dBFS RMS, rounded to 16 bits and clipped by the
bit-exact hard clip at ``CLIP_LEVEL`` 23198, 9 dB above the RMS. At this
drive the uncorrected NMSE against G u is -13.8 dB on the
Wiener-Hammerstein PA and -10.6 dB on the arctangent PA, against -13.806 dB
and -10.46 dB in the thesis (Section 3.2), so the PA runs into compression
as in the thesis. The clip changes these figures by less than 0.01 dB. It
keeps the predistorted signal inside the 16-bit range, because the
Wiener-Hammerstein PA delivers the clipped peak of 0.708 at \|y\| of about
0.72 and the arctangent PA at about 0.93. Without the clip, peaks up to
0.97 of full scale occur, above what either PA delivers at \|y\| = 1 (0.85
and 0.73).

Every coefficient of order k gets the step 2^-kappa_k with

.. math::

   \kappa_k = \max(\kappa_{min}, \mathrm{round}(\log_2(K\, E|\phi_k|^2 / \alpha)))

where K is the number of enabled coefficients and E\|phi_k\|^2 =
E\|u\|^(2k+2) is taken over 2^17 samples of the stimulus (seed 7). The
settings and the resulting exponents are listed below.

==========================  =====  ============  =============================  ===================
Engine                      alpha  kappa_min     Wiener-Hammerstein, k = 0..12  Arctangent
==========================  =====  ============  =============================  ===================
PA characterization         2^-2   3             4, then 3                      3 for every order
Predistorter learning       2^-4   4             6, then 4                      4 for every order
==========================  =====  ============  =============================  ===================

The values come from runs of the whole loop. Larger learning steps (a floor
of 3, 2 or 1) converge faster in the first passes, but a pass over a block
with a stretch of peaks near its end then commits a set that is 10 to 40 dB
worse, which the verification must roll back. The update reaches the forward
value M_pa + 5 samples late and the basis is close to collinear at 15 times
oversampling, so large steps turn unstable on the peaks. Smaller steps
(floors of 5 and 6) end 3 to 5 dB higher after 2^19 updates.

Results
~~~~~~~

The figures of the twin with the settings above and its default verdict
(divergence margin 1 dB, recheck margin 6 dB, acceptance level -128 dB) are
listed below. They come from the commands at the end of this section, with
``--seed`` for seeds 2 and 3. The NMSE after a number of commits is measured
on the capture that follows the commit, and the final figures are for the
seeds 1, 2 and 3.

=============================================  ======================  ======================
Figure                                         Wiener-Hammerstein      Arctangent
=============================================  ======================  ======================
Order and memory (actuator and PA model)       13 and 3                13 and 0
Uncorrected NMSE                               -13.8 dB                -10.6 dB
After 1, 2, 4 and 8 commits (seed 1)           -39.3, -44.9, -48.4,    -31.5, -33.6, -32.9,
                                               -52.2 dB                -36.9 dB
Final NMSE after 539,104 updates               -54.4, -53.9, -55.3 dB  -42.7, -43.0, -42.3 dB
Rollbacks and rechecks (seeds 1, 2 and 3)      1 and 0, 1 and 1,       2 and 3, 1 and 2,
                                               1 and 1                 1 and 0
=============================================  ======================  ======================

The drifting PA with the step at capture 12 is rolled back at the capture
after the step, re-characterized and relearned, and ends at -45.5 dB. The
system NMSE against the observation lies about 1 dB above the figure
against G u at an SNR of 60 dB (-53.3 against -54.4 dB on seed 1). At an
SNR of 40 dB (``--snr 40``) it stops near -40 dB while the figure against
G u still reaches -55.1 dB.

The twin disables the rollback limit unless ``--rollback-limit`` is given.
Rolled-back passes count their updates, as ``SUP_COMMITS`` counts their
commits. NMSE against G u is read as against the actuator input u, after
the hard clip, as the evaluate pass forms it.

The commands of the figures are listed below. ``--expect -40`` makes a run
exit with 1 when its final figure is above -40 dB. Other options set the
seed, the drive, the clip, the SNR, the steps, the block length, the
update schedule and the rollback settings.

=================================================  ====================================
Command                                            Run
=================================================  ====================================
``python3 dv/model/run_twin.py --check``           Self-checks
``python3 dv/model/run_twin.py --pa wh``           Wiener-Hammerstein PA, seed 1
``python3 dv/model/run_twin.py --pa arctan``       Arctangent PA, seed 1
``python3 dv/model/run_twin.py --pa drift``        Drifting PA, step at capture 12
``python3 dv/model/run_twin.py --pa et``           ET plant of ``loop_learn_et``, with
                                                   the options given in "Learning on a
                                                   tracked supply"
=================================================  ====================================

Decimated observation
~~~~~~~~~~~~~~~~~~~~~

The option ``--decimation R`` (2, 4 or 8) runs the twin with an observation
ADC at 1474.56/R Msps and no anti-alias filter. Each observation sample is
then the PA output at its instant, and only its spectrum aliases. The path
delays the PA output by the fraction ``--lag`` in 1/64 sample (16 unless
given) with a Kaiser-windowed sinc of 129 taps (beta 10, error below -100 dB
up to 0.45 of the sample rate), divides it by G, adds the noise and keeps
one block position in R, the first at ``--sample-phase``. Only the kept
samples are rounded to 14 bits and counted for overrange. The Farrow
interpolator of the alignment unit, as the specification gives it (Farrow
interpolator), moves u and y_c by the same fraction, with its integer taps
over 2^16 and the data in float64. Every tuple then lines up with an
observation instant, and z is zero in the tuples whose observed flag is
low.

Both engines take every tuple of the block, so their histories and the pass
schedule are those of R = 1, and the twin still counts B updates for every
committed learn pass. Where the flag is low, the PA engine makes no update
and the learning engine's e(n), and with it every beta_r(n), is zero. The
evaluate pass and the verdict sum \|u - z\|^2 and \|u\|^2 over the
observed tuples. The NMSE against G u is taken over every sample of the
block with u as sent, as at R = 1. At R = 1 the twin takes none of these
steps. ``run_twin.py --pa wh`` ends at -54.43 dB as in the results above,
and the twins of ``loop_learn_wh`` and ``loop_learn_cfr`` end at -56.80 and
-57.16 dB against G u, as in "Closed loop".

The step vectors for R = 4 were chosen for the release target, which is the
target of ``loop_learn_cfr``: the Wiener-Hammerstein PA at order 13 and
memory 3, both CFR stages and the clip, a cold start, 2^19 updates counted
as B per committed pass, and -40 dB or better against G u. The runs use the
settings of that case (``--peak-cancellation --accept-level -48
--round-bank``). The chosen exponents are listed below with those of the
loop cases at R = 1, in the form of the ``STEP`` registers of both engines.
Each value applies to every memory tap.

=====================  ==================================  ============  ============
Engine                 ``STEP`` slots                      R = 1         R = 4
=====================  ==================================  ============  ============
PA characterization    13 m + p, m = 0 to 3, p = 0 to 12   4 for p = 0,  4 for p = 0,
                                                           3 above       3 above
Predistorter learning  13 q + k, q = 0 to 3, k = 0 to 12   4 for k = 0,  2 for k = 0,
                                                           3 above       1 above
=====================  ==================================  ============  ============

A block at R = 4 holds a quarter of the errors, so the learning exponents
are those of R = 1 less log2 R = 2, and a pass moves the weights about as
far as a pass at R = 1. The PA exponents stay at the R = 1 values, because
3 is the least that the PA engine's ``STEP`` accepts and order 0 at 3 gave
3 rollbacks on seed 3. The final NMSE against G u and the rollbacks of the
chosen vectors and of their neighbours are listed below for seeds 16 (the
seed of ``loop_learn_cfr``, observation seed 16), 1, 2 and 3 (observation
seed 1000 plus the seed). The vectors one step larger have exponents that
the ``STEP`` registers refuse (0 for learning, 2 for the PA), and were run
in the twin only.

====================================  ===  ================================  ==========
PA and learning exponents (k = 0,     R    Final NMSE in dB, seeds 16, 1,    Rollbacks
then above)                                2, 3
====================================  ===  ================================  ==========
4, 3 and 2, 1 (chosen)                4    -57.20, -55.96, -55.30, -58.40    0, 0, 0, 1
4, 3 and 1, 0 (learning one larger)   4    -53.57, -60.09, -56.20, -52.88    4, 5, 5, 6
3, 2 and 2, 1 (PA one larger)         4    -57.14, -56.17, -55.29, -58.21    0, 0, 0, 1
4, 3 and 4, 3 (R = 1 values)          4    -52.66, -52.39, -52.73, -52.93    0, 0, 0, 0
6, 5 and 6, 5 (R = 1 values plus 2)   4    -48.68, -49.55, -49.01, -48.28    0, 0, 0, 0
4, 3 and 4, 3 (loop cases)            1    -57.39, -55.19, -52.20, -57.84    1, 2, 0, 0
====================================  ===  ================================  ==========

The chosen vectors also end at -58.32 and -58.12 dB on seeds 4 and 5, at
-58.45, -57.93 and -58.40 dB with sampling phases 1, 2 and 3, and at -57.38
and -56.67 dB with fractions of 0 and 40/64 (seed 16, no rollback in any of
these). The NMSE against G u in dB on the capture after 1 to 34 commits on
seed 16 is listed below.

====================================  =====  =====  =====  =====  =====  =====
Exponents, R; commits                 1      2      4      8      16     34
====================================  =====  =====  =====  =====  =====  =====
Chosen, 4                             -41.2  -45.2  -49.3  -52.1  -54.7  -57.2
Learning one larger, 4                -39.3  -41.6  -50.2  -53.1  -54.2  -53.6
R = 1 values, 4                       -38.5  -41.8  -44.4  -49.0  -51.0  -52.7
Loop cases, 1                         -31.9  -46.1  -48.7  -52.2  -53.3  -57.4
====================================  =====  =====  =====  =====  =====  =====

The learning update reaches the forward pass M_pa + 5 samples late, as at
R = 1. At the chosen steps 1 pass of the 136 in the four seeds committed a
worse set (-40.95 dB after -53.58 dB on seed 3), which the verification
rolled back, against 3 rollbacks in the same seeds at R = 1 with the loop
cases' steps. With the learning step one larger, 4 to 6 passes on every seed
committed sets between -24.3 and -47.8 dB, and 6 is the number of
rollbacks that the cycle budget of the learn cases allows. With the chosen
steps and a further delay of the update (``--delay``) of 0 or 12 samples
instead of 4, seed 16 ends at -54.63 and -53.37 dB with 1 and 2 rollbacks.

The Farrow error on u and on y_c for the 100 MHz carrier at R = 4 is listed
below. It was taken with the final set of seed 16 on one fresh block, as the
power of the moved signal less the signal delayed by the 129-tap sinc, over
the power of the latter, over every tuple (the observed tuples agree within
0.1 dB). The difference term is the PA model (the engine's last h) on the
actuator output recomputed from the moved u with the weights of y_c, less
the model on the moved y_c. The learning engine's error carries it from the
start of a block, where at R = 1 it is zero.

=========================  ========  ========  ========  ========  ==========================
Figure in dB, at fraction  0         16/64     32/64     48/64     Worst of 0, 4/64 to 60/64
=========================  ========  ========  ========  ========  ==========================
Farrow error on u          -115.0    -85.9     -86.0     -92.3     -85.9
Farrow error on y_c        -114.8    -85.8     -85.9     -92.0     -85.8
Difference term over       -129.8    -103.4    -103.6    -109.5    -103.4
\|u\|^2
=========================  ========  ========  ========  ========  ==========================

The difference term lies 63 dB below the target and 46 dB below the NMSE
reached, so the Farrow does not limit the loop at this carrier. The twin
does not round the moved u and y_c to 16 bits. Rounding them would add
about -86 dB at -12 dBFS RMS, as much as the Farrow's error.

The decimated path has not been run with the block's alignment. The
fraction is known exactly to the twin, and ``--aligned-path`` refuses
R > 1. R = 2 and R = 8, the drifting PA, the ET plant and the ACPR at R > 1
have not been run. The noise has the same SNR per sample as at R = 1. The
checks that ``--check`` adds for the decimated path (make target
``twin_check``) are listed below.

==============================  ==========================================================
Check                           Pass condition
==============================  ==========================================================
Decimated update                200 samples at R = 4 and phase 1 give the same weights as
                                the loop written out with e zero where unobserved, within
                                1e-12, and every tuple observed gives the weights of the
                                plain update exactly
Farrow                          Tones at 0.05 and 0.2 of the sample rate are moved by
                                every fraction m / 64 within -57 dB
Decimated path                  At R = 4 and phase 3, tones up to 0.41 of the sample rate
                                are sampled at their instants within 1e-5, with zeros
                                between, and at R = 2 only the observed samples count
                                for overrange
Decimated PA characterization   The memory polynomial of the PA check is identified
                                to an NMSE below -60 dB at R = 4, from 48 blocks of
                                4,000 samples, as many updates as at R = 1
Decimated loop                  Four commits from a cold start at R = 4 and phase 1, with
                                the chosen steps and the clip alone, reach -40 dB or
                                better against G u (-49.26 dB)
==============================  ==========================================================

The figures come from one command, with ``--seed``, ``--obs-seed``,
``--pa-steps``, ``--learn-steps``, ``--sample-phase``, ``--lag`` and
``--delay`` for the other rows. One run of the twin at R = 4 took 13 to 41
seconds on the shared machine (14 seconds for the chosen vectors on seed
16), and ``--check`` takes about 5 seconds. The command is::

   python3 dv/model/run_twin.py --pa wh --peak-cancellation --accept-level -48 \
       --round-bank --seed 16 --obs-seed 16 --decimation 4 --farrow \
       --pa-steps 4,3,3,3,3,3,3,3,3,3,3,3,3 --learn-steps 2,1,1,1,1,1,1,1,1,1,1,1,1

Cases at a decimated observation
================================

The cases below run the block with ``OBS_DECIMATION`` at 1 to 3. The
capture and alignment cases take their observation from the file driver.
Each capture there has a beat plan of its own, which gives the edge of its
first beat counted back from k_0, and the beats left out or added relative
to that beat. The beat of edge k holds the full-rate samples 4k + lR of the
model path, and the beat phase changes only in the quiet stretch between
segments, where no capture checks beats. The supervisor and loop cases use
the observation path of the testbench with the keys ``decimation`` and
``beat_phase`` (1 at R = 4). After every capture the cases read
``CAP_STATUS.DECIMATION``, and ``CAP_OBS_FIRST``, ``CAP_OBS_ENERGY_LO`` and
``CAP_OBS_ENERGY_HI`` where the trigger edge is certain. After every
alignment they also read ``STATUS[15:14]``. The cases are defined in
``dv/tests/cases/decim_cases.py`` and ``dv/tests/cases/decim_loop.py``.

Capture and alignment
---------------------

The capture and alignment cases are listed in the table below. Each one
compares the transmit output and every register read with the model, and
the buffer reads cover the first 64 and the last 16 written observation
samples, the 16 samples after them, every seventh written sample, and every
29th word of u and y.

=========================  ==============================================================
Case                       Checks
=========================  ==============================================================
``capture_decim_r2``       L = 2K at R = 2, the first beat at each of the 2 edges of its
                           window
``capture_decim_r4``       L = 4K at R = 4, the first beat at each of the 4 edges
``capture_decim_r8``       L = 16K at R = 8, the first beat at each of the 8 edges
``obs_first_beat_window``  L = 1K at R = 2, 4 and 8. The first beat at every edge of
                           the window passes. A beat one edge before the window or one
                           edge after it with none inside, and a second beat at the
                           last edge of the window, abort with ``CAP_OBS_MISS``
``obs_beat_miss``          L = 2K at R = 4. A missing due beat, an extra beat one edge
                           early, a due beat moved one edge early and a missing last
                           due beat abort. An extra beat one edge after the last due
                           beat and a missing beat R edges after it pass
``align_decim_r2``         L = 8K, W = 4096 at R = 2, residual delays -256, 3, 3.25
                           and 256, each against the model
``align_decim_r4``         The same at R = 4 with -256, 3.5, -17.75 and 256
``align_decim_r8``         The same at R = 8 with -256, 0, 5.625 and 256
``align_decim_edge``       L = 4K, W = 1024 at R = 4, lags -257 and +257 fail with
                           ``ALIGN_EDGE``
``capture_obs_energy``     L = 16K at R = 1 and R = 4, at -12 dBFS and with a path gain
                           of 3, E_obs read in full. The hot capture at R = 1 sums
                           about 2^43
=========================  ==============================================================

The generator checks that the model takes the planned first beat, and that
each measured delay lies within 3/64 sample of the applied one at R = 2,
5/64 at R = 4 and 10/64 at R = 8. Each lag of the correlation sums only
W / R products, and at R = 8 the model measured 9/64 sample at an applied
delay of 0 (``align_decim_r8``). The bounds only keep the stimulus plan
honest, and the registers are compared with the model.

Supervisor and closed loop
--------------------------

The supervisor cases are listed in the table below. They run in the
settings of ``loop_unusable`` (characterize only) or of the learn mode
cases, with the step vectors of R = 4 where the case starts at R = 4.

=======================  ================================================================
Case                     Checks
=======================  ================================================================
``obs_low_power``        Characterize only, at R = 1 and then R = 4 after a stop, an
                         apply and a cold start. A dead ADC (zeros) and a silent
                         observation (path noise alone at -60 dBFS) each freeze with
                         ``FREEZE_LOW_POWER``. The retry fails again, starts no
                         alignment (no pass-end event) and reads E_obs of 0 for the
                         dead ADC. The freeze clears once the path returns
``obs_overrange_r4``     Characterize only at R = 4. A path gain of 3 freezes with
                         ``FREEZE_OVERRANGE``, with the same retry and recovery
``obs_dead_link``        Learn mode at R = 4. Observation tvalid low while a commit
                         awaits verification aborts the capture with ``CAP_OBS_MISS``,
                         rolls the set back and freezes with ``FREEZE_ABORT``. After the
                         link returns a set is accepted again
``obs_apply_learn``      Learn mode at R = 1 until a set is accepted, then
                         ``OBS_DECIMATION`` = 2 applied and the path switched once
                         the apply reads done. The verified set stays on air, the PA
                         model is not ready, a baseline is pending and both alignment
                         holds are released. The baseline, a PA model and an accepted
                         set follow at R = 4, with the steps of R = 1 kept
``obs_apply_drain``      The same with the apply written during a learning pass and
                         both stage thresholds at 16000 (zero pulse tables, so no
                         sample changes). No peak is dropped while the apply waits,
                         and fewer than 64 per stage once it is taken
``learn_zero_tone_r4``   ``learn_zero_tone`` at R = 4 with the step vectors of R = 4
``stat_obs_tap_r4``      ``stat_obs_tap`` at R = 4, with the carrier bins at
                         1474.56 MHz / 1024 and the snapshot schedule longer by 192
                         edges
``loop_learn_subnyq``    ``loop_learn_cfr`` at R = 4, described below
=======================  ================================================================

The apply cases switch the path after the apply, because the first beat of
the next capture is checked about 330 edges after its arm. The drain case
relies on the stimulus of its seed, in which the CFR model drops no peak at
these thresholds and finds a peak about every 82 lines per stage, so a drain
request held for a whole capture cycle would drop several hundred.

The closed loop ``loop_learn_subnyq`` is built like ``loop_learn_cfr`` (seed
16) with ``OBS_DECIMATION`` = 2 and the step vectors of the Sub-Nyquist
observation section (PA 4 for p = 0 and 3 above, learning 2 for k = 0 and 1
above). It checks the release target as ``loop_learn_cfr`` checks its own:
NMSE against G u of -40 dB or better after 2^19 updates, within 1.5 dB of
the float twin at R = 4 (phase 1, fraction 16/64, observation seed 16), an
adjacent-channel improvement of 15 dB or more, and the latency of 94 through
the compared prefix. It leaves out ``stat_oob`` and ``stat_oob_fall``, whose
estimator sits on the observation tap, and reads ``STATUS[15:14]`` and
``CAP_STATUS.DECIMATION`` at the end. Its budget allows four times the PA
passes of R = 1, so its stream holds 25,875,674 lines against 21,676,427 for
``loop_learn_cfr``.

Results
-------

Every case of the two tables above passes its ``make build/test/NAME/result``
target except ``loop_learn_subnyq``, and so do ``loop_unusable``,
``learn_obs_faults`` and ``learn_zero_tone`` with their changed
expectations. The figures of ``loop_learn_subnyq`` are listed in the table
below. It was simulated in 33 minutes beside the other three closed loops,
in 42 capture cycles with 32 sets accepted, 2 rollbacks and 1 recheck.

=============================================  ========================  ================
Figure                                         Measured                  Target
=============================================  ========================  ================
NMSE against G u after 539,104 updates         missed: -37.62 dB         -40 dB or better
Float twin at R = 4, phase 1, fraction 16/64   -58.49 dB, no rollback
Difference to the float twin                   missed: 20.87 dB          1.5 dB or less
Diagnosis, phase of G fitted                   -37.76 dB at +0.13
                                               degrees
Diagnosis, phase and delay fitted              -56.81 dB at -0.106
                                               sample, twin -58.58 dB,
                                               1.77 dB apart
ACPR at the PA output before and after         -33.50 and -49.57 dB
Adjacent-channel improvement                   16.07 dB                  15 dB or more
=============================================  ========================  ================

The case misses both NMSE targets, and its checks ``loop_nmse`` and
``loop_twin`` are listed in ``dv/known_issues.txt``.
The loop learns toward G u delayed by the residual error of the delay that
the alignment measures, -0.106 sample at R = 4, where each lag of the
correlation sums W / R products (see ``model_subnyquist_delay`` in
"Self-check"), against -0.046 sample at R = 1. With the phase and delay
fitted the distance to the twin moved with the timing of the capture
cycles, and two builds whose supervisor took two more cycles per capture
cycle for its power check measured 0.93 dB and 1.33 dB (-57.65 and
-57.24 dB). The improvement lies 1.07 dB above its limit.

Changed expectations at R = 1
-----------------------------

The supervisor now compares E_obs with the power floor before it starts the
alignment, so a dead path with zeros in ``loop_unusable`` and
``learn_obs_faults`` and zero input in ``learn_zero_tone`` freeze with
``FREEZE_LOW_POWER`` instead of ``FREEZE_ALIGN``. The command files of every
other case at R = 1 are unchanged.

Crest factor reduction
======================

Measurements
------------

The CFR cases measure the peak-to-average power ratio (PAPR) at a CCDF
probability of 1e-4 and the error vector magnitude (EVM) on the block
output of the valid beats, with the identity set in the active bank. Both
are computed in ``dv/model/tdpd_model/measure.py`` from the dump and from
the model output, and are reported for the input as well.

The CCDF at a level is the fraction of the N samples whose power
\|y\|^2 exceeds that level times the mean power of the N samples. The PAPR
at probability q is the smallest level that no more than k = floor(q N)
samples exceed, that is 10 log10 of the power of the sample of rank k + 1
from the top over the mean power. The case also reports a 95 % interval,
the levels of the ranks k -+ d with d = ceil(1.96 sqrt(k c)). The factor c
is the size-weighted mean length of the runs of consecutive samples above
the level, because the samples over a level come in runs at 15 times
oversampling and are not independent.

The EVM is measured against the CFR input x (the gap-zeroed transmit
samples) after the best complex gain g, the one that minimizes the sum of
\|y - g x\|^2 over the valid samples:

.. math::

   \mathrm{EVM} = \sqrt{\frac{\sum |y - g x|^2}{\sum |g x|^2}},
   \qquad g = \frac{\sum x^* y}{\sum |x|^2}

It is a time-domain figure, so it also counts any error outside the
carriers, such as the spectral spread of the hard clip.

Model
-----

The CFR part of the model is ``dv/model/tdpd_model/cfr.py``. It follows the
Crest factor reduction section bit for bit and runs each stage over the
whole stream: the interpolator, the over-threshold count, the peak search
across beat edges, one allocation per beat at its allocation edge to the
lowest free generator, the weight from the 34-bit reciprocal square root,
the exact sum of the pulse products and the rounded, saturated subtraction.
Edges are numbered like the transmit lines, so stage A loads line i at edge
i + 1 and allocates its peak at edge i + 12, and stage B at edges i + 34 and
i + 45.

An apply is described by its drain edge D, the edge at which the drain
request is raised. Allocation is then stopped at edges D + 1 to E, where
E = max(D + 1, A + 32) and A is the last allocation of either stage at or
before D, and the new settings are active from edge E + 1. The testbench
cannot place D exactly, because it depends on the APB transfer, the
register pipeline and the supervisor, so the post-check ``cfr_path`` tries
every D in the window of the apply, from the first line at which the
output departs from the settings before it, and passes when one D explains
every line. It reports the range of such D and E - D, which the
specification bounds by 32. Counters read after an apply are recorded by
the ``record`` command and compared with the model for the D found.

A reset splits the stream into segments. The lines sampled in reset and in
the first cycle after it are not taken, output lines from 93 lines before
the reset to the first taken line are empty, and every segment starts with
zero history, the reset settings and zero pulse tables. Each
segment is run after 20 lines without ``tvalid``, because stage A subtracts
the pre-cursors of the first pulses from the zero samples ahead of the
segment, and stage B interpolates across them. Both stages also run over 64
lines of zeros after the stream, so the tails of the last stage A pulses
reach stage B, which interpolates and searches them.

Settings
--------

The PAPR cases use the settings of ``papr_settings`` in
``dv/tests/cases/cfr_cases.py``, which other cases can take for their own
carriers and drive. They are listed below, in dB above the carrier RMS of
-12 dBFS.

==========================  ==========================================================
Setting                     Value
==========================  ==========================================================
Stage A threshold           7.6 dB (19,745)
Stage B threshold           7.4 dB (19,295)
Generators                  8 in each stage
Hard clip level             7.5 dB (19,519), the PAPR target, as a backstop
Pulse                       Sum over the carriers of a sinc over the occupied
                            bandwidth (3,276 subcarriers of 30 kHz) at the carrier
                            centre, Kaiser window with beta 6 over the 256 taps,
                            tap 128 scaled to 0x7FFF
==========================  ==========================================================

Stage A takes the large peaks. Stage B takes the peaks that the sum of close
pulses raises again, and the peaks that stage A dropped. The model with these
settings gives, over the seeds 1 to 12 of the stimulus, a PAPR of 7.44 to
7.45 dB on both signals, and an EVM of 2.45 to 2.88 % on the 100 MHz
carrier and 2.62 to 2.87 % on the four carriers. The margins to both
targets are therefore small.

Over the same seeds and the seeds of ``cfr_papr_100m`` and
``cfr_papr_400m``, the two stages drop 0 to 5 peaks in 2^20 samples
(0 to 1 on the 100 MHz carrier), out of about 1,200 and 4,900 peaks found.
Every dropped peak is the smaller of two peaks in one beat, and no peak
was dropped for want of a free generator. At most 2 samples were clipped.
The one allocation per beat of the specification therefore has no
measurable effect on the PAPR at 1e-4, which is set by about 100 samples
of each run.

The pulse keeps the cancellation noise inside the carriers. A pulse wider
than the carriers lowers the EVM but spreads noise into the adjacent
channels, and a narrower one raises the EVM by 0.1 to 0.3 %.

Cases
-----

The CFR cases are defined in ``dv/tests/cases/cfr_cases.py``. Each writes
its pulse tables while the stages are disabled, applies its settings before
the stream and keeps the identity set, so the block output is the CFR
output. The testbench compares every line that does not depend on the
drain edge of an apply, and ``cfr_path`` compares every line. The cases are
listed in the table below.

=======================  ===============================================================
Case                     Checks
=======================  ===============================================================
``cfr_papr_100m``        The settings above on 2^20 samples of one 100 MHz carrier at
                         -12 dBFS. PAPR at 1e-4 of 7.5 dB or below and EVM of 3 % or
                         below on the dump (``cfr_papr``), every counter read back
``cfr_papr_400m``        The same on four carriers over 400 MHz
``cfr_papr_100m_sN``     The same as ``cfr_papr_100m`` on stimulus seeds 2, 3 and 11,
                         seed 11 having the highest EVM and a stage A drop in the
                         model runs above
``cfr_papr_400m_sN``     The same as ``cfr_papr_400m`` on stimulus seeds 2, 3 and 8,
                         seed 8 having the most drops in the model runs above
``cfr_group_edge``       Two and three narrow peaks within 16 samples either side of
                         439 beat edges, centred on whole and half samples so that they
                         fall on even and odd 2x positions, with gaps and a random
                         stage B pulse
``cfr_drop``             Bursts of one peak in every beat and a hot OFDM stretch with 3
                         and 5 generators, so that most peaks are dropped. Every counter
                         and both drop events read back
``cfr_threshold``        Lone samples with \|x\|^2 exactly T^2 (no peak, not clipped) and
                         T^2 + 1 (a peak, clipped), and pairs of equal samples whose odd
                         2x sample lands exactly at T^2 and just above it, stage and clip
                         levels equal
``cfr_tone``             Full-scale tones at 1 MHz, -200 MHz and a quarter of the sample
                         rate, whose ripple makes peaks in every beat, and a gap
``cfr_zero``             Zero input at thresholds and clip level of zero, with gaps
``cfr_drain``            A peak in every beat. An apply disables stage A with eight
                         generators playing and ``STATUS`` shows it draining, the
                         table is rewritten at once under traffic, and a second apply
                         disables stage B. The apply edge lies at most 32 edges after
                         the drain request
``cfr_generators``       A peak in every beat and gaps. Seven applies change the
                         generator counts of both stages through 1 to 8 with every
                         generator playing
``cfr_apply_capture``    An apply written while the supervisor captures in
                         characterize-only mode. Allocation goes on until the capture
                         cycle ends and the apply takes new thresholds and generator
                         counts
``cfr_table_access``     Both tables written and read in full, byte strobes, refusals
                         while a stage is enabled, unlisted words, reads and writes in
                         the first cycle after resets of 3 and 1 cycles, tables zero
                         after each reset, new tables used after the resets
``cfr_reset_traffic``    Resets of 3 and 1 cycles with pulses in flight and gaps,
                         tables zero after each reset and written again under
                         traffic, the stages enabled again by applies after each
=======================  ===============================================================

Results
-------

Every CFR case passes against the design, with every output line equal to
the model.

The figures of the last run are listed below. The run times are those of
the make target ``$(BUILD)/test/CASE/result`` (generator, simulation and
post-check) with three cases in parallel on a shared machine with eight
cores. The cases on further seeds were timed on a more heavily loaded
machine.

=======================  ===================================================================  ========
Case                     Figures                                                              Run time
=======================  ===================================================================  ========
``cfr_papr_100m``        PAPR at 1e-4 7.44 dB (95 % interval 7.44 to 7.44 dB) from 9.62 dB,   72 s
                         EVM 2.66 %, 521 and 656 peaks cancelled, none dropped, no sample
                         clipped
``cfr_papr_400m``        PAPR at 1e-4 7.44 dB (95 % interval 7.44 to 7.45 dB) from 9.62 dB,   79 s
                         EVM 2.75 %, 2,196 and 2,758 peaks cancelled, one dropped by stage
                         B, no sample clipped
``cfr_papr_100m_s2``     PAPR 7.45 dB from 9.68 dB, EVM 2.82 %, 554 and 687 peaks             161 s
                         cancelled, none dropped, no sample clipped
``cfr_papr_100m_s3``     PAPR 7.44 dB from 9.61 dB, EVM 2.66 %, 555 and 714 peaks             144 s
                         cancelled, none dropped, no sample clipped
``cfr_papr_100m_s11``    PAPR 7.44 dB from 9.88 dB, EVM 2.88 %, 547 and 679 peaks             112 s
                         cancelled, one dropped by stage A, no sample clipped, every
                         counter equal to the model
``cfr_papr_400m_s2``     PAPR 7.45 dB from 9.63 dB, EVM 2.78 %, 2,181 and 2,729 peaks         147 s
                         cancelled, none dropped, no sample clipped
``cfr_papr_400m_s3``     PAPR 7.44 dB from 9.61 dB, EVM 2.73 %, 2,121 and 2,670 peaks         142 s
                         cancelled, none dropped, no sample clipped
``cfr_papr_400m_s8``     PAPR 7.45 dB from 9.70 dB, EVM 2.80 %, 2,214 and 2,777 peaks         132 s
                         cancelled, 2 dropped by stage A and 3 by stage B, no sample
                         clipped
``cfr_group_edge``       439 edges, 429 with peaks on both sides and 187 with three or more   32 s
                         within 16 samples, 486 and 540 stage A allocations at even and odd
                         2x positions
``cfr_drop``             4,240 of 5,225 stage A peaks and 5,486 of 7,083 stage B peaks        23 s
                         dropped
``cfr_threshold``        21 and 30 samples at the threshold at even and odd 2x positions, 21  27 s
                         and 34 just above it, 55 stage A peaks, 12 samples clipped
``cfr_tone``             39,894 and 14,582 peaks, of which 36,990 and 11,696 dropped, 39,211  23 s
                         samples clipped
``cfr_zero``             Every counter zero                                                   21 s
``cfr_drain``            Stage A disabled with 8 generators playing, apply 32 edges after     24 s
                         the drain. Stage B disabled 30 to 32 edges after its drain
``cfr_generators``       Seven applies over 1 to 8 generators, each apply edge 8 to 32 edges  58 s
                         after its drain over the drain edges that explain the output
``cfr_apply_capture``    Apply written once the supervisor reads as capturing, after line     50 s
                         1,000, drain at line 10,828 after the capture cycle, 8 and 8
                         generators playing
``cfr_table_access``     2,643 commands, every APB outcome as specified                       20 s
``cfr_reset_traffic``    Output empty from 93 lines before each reset, zero history and zero  21 s
                         tables after it
=======================  ===================================================================  ========

Envelope-tracking supply output
===============================

Model
-----

The supply codes are computed by ``dv/model/tdpd_model/envelope.py`` as the
section "Envelope-tracking supply output" of the specification defines them,
in integers. It builds the square-root table and the fractional weights from
their formulas and reads neither from the RTL. Its input is the clip input v
of every line, taken from the CFR model (the output of stage B, zero on lines
without ``tvalid``), and a schedule of settings over the edges, numbered like
the transmit lines. A group of v whose input line is g takes its settings at
its clip input edge g + 67. Its clip setting and shaping bank give h, and
the output group g - 7 takes the filter, delay, weights, mode and clamp of
the same settings. F(n) is filtered with the coefficients of the output
group of n, so after a filter change the delay reads old F values in the
groups ahead of a lead and new ones in the groups behind a lag. Beats
loaded in reset or at edges 0 to 47 after it carry 0xFFFF, and v is zero for
every group that reaches the clip from the first reset edge up to the first
line taken after reset. The same code with real arithmetic, an exact square
root and no rounding gives the float path of the accuracy check.

An apply is predicted exactly. A case writes the apply command with
``logw`` after ``at N``, so the transfer completes at the edge of line
N + 1, and with the supervisor stopped and the CFR stages disabled the apply
edge is line N + 3, or 20 edges after the previous apply edge if that is
later. The post-check ``env_edges`` compares the logged edges with the
prediction. The case builder keeps the shaping banks, the applied and
shadow settings and the bank replaced by an apply, and expects ``pslverr``
for every table write to a bank in use.

With the supervisor running or a CFR stage enabled the apply edge cannot be
predicted, because the apply waits for the safe point and for the drain.
``env_found_applies`` therefore logs ``STATUS`` from the apply command until
``APPLY_PENDING`` has cleared, and the post-check ``env_found`` finds the
edge. A read that shows the bit set saw a cycle from its setup cycle on and
one that shows it clear a cycle up to its completing edge, which bounds D.
The clip input comes from the CFR model with the drain edges that explain
the transmit dump (as ``cfr_path`` finds them). Every edge within the bounds
is tried in turn, and the first whose model matches the supply dump up to
the reach of the next apply is kept.

The end of the protection of a replaced bank is placed by
``env_protect_end``, whose table writes use ``try``. The specification gives
the apply edge D = X + 2, and the envelope unit takes a table write at the
edge after the one that samples its setup phase, with two wait states. The
post-check ``env_protection`` compares the outcome of every write with the
outcome that its take edge gives, so a protection that ends at D + 19 or
D + 21 fails, and the model self-check shows both failing on synthetic
outcomes.

Checks
------

A case that changes no supply setting checks through
``tdpd_tb_env_chk.sv`` that every code is 0xFFFF and that ``tvalid`` follows
reset, so every existing case checks the stream of the reset settings. A
supply case gives ``env_expect`` with the model's stream from 90 lines
ahead of transmit line 0 to 5 lines after the last, sampled on the same edge
as the transmit output line, so a beat that leaves one cycle early or late
fails. The post-checks are listed in the table below.

==================  ==========================================================
Post-check          Pass condition
==================  ==========================================================
``env_expect``      Every line of the supply dump equals the expected line
``env_edges``       Every logged apply command completed at the predicted edge
``env_accuracy``    Every dumped code is within 3 LSB of the float path with
                    the same settings, tables, coefficients and weights
``env_found``       Every line of the supply dump equals the model with apply
                    edges found within the bounds of the status reads, every
                    found edge is at least X + 2 and at least 20 edges after the
                    previous one, and status reads saw an apply wait for the
                    supervisor and one wait for a drain
``env_protection``  Every write to a replaced bank completes three edges after
                    the edge that samples its setup phase, is refused when
                    taken one edge after that edge at or before D + 20 and
                    accepted after it, each bank's outcomes turn once from
                    refused to accepted, and each word read back holds the
                    written word after an accepted write and its old value
                    after a refused one
==================  ==========================================================

The model self-check (``dv/model/selftest_env.py``, part of
``model_selftest``) compares the tables with their closed forms, and checks
the identity settings, whole-sample delays as exact shifts, the filter on a
constant envelope, both saturations of F, the clamps, constant mode, reset
and fill, the group at which each setting changes, the float path, and the
post-checks on ideal and faulty dumps. The protection check is run on
synthetic outcomes of ``env_protect_end`` that end the protection at D + 20,
at D + 23 and with a refused write that changed its word. ``env_found`` has no
synthetic test and is exercised by its case alone.

Cases
-----

The cases are defined in ``dv/tests/cases/env_cases.py`` and run alone with
``make env``. Each compares every supply and transmit line with the model,
apart from ``env_protect_end``, whose supply keeps the reset code.
They are listed in the table below.

=====================  ===================================================================
Case                   Checks
=====================  ===================================================================
``env_reset_values``   Reset values of the settings and of both banks, 0xFFFF through
                       fill and stream, clamped-code count zero
``env_identity``       ET on with the reset table and filter, OFDM, corner and full-range
                       samples, \|u\| at and above one
``env_lead16``         Delay -1024 with a low-pass filter and a detrough shape
``env_lag48``          Delay 3072 with the same settings
``env_fractions``      Twelve delays under traffic: fractions 0, 1/64 and 63/64 at whole
                       parts from -16 to 47 samples
``env_fir_sets``       Seven filter sets under traffic: two low-pass sets, negative taps,
                       F saturated high and low, a sparse set and the identity
``env_banks``          Bank 1 written by byte strobes, both banks rewritten and switched
                       by applies under traffic
``env_const``          Constant codes 0x0000, 0x8000, 0xFFFF and 0x00FF, ET switched on
                       and off, a floor of 0xFFFF
``env_clamps``         Floor and ceiling clamps on a shape that dips below the floor, a
                       ceiling below the floor, a filter that overshoots, and the
                       clamped-code counter ``STAT_COUNT8`` equal to the model
``env_gaps``           Bursts of 20 to 400 lines between gaps of 1 to 60, supply leading
                       by 16 samples, both peak-cancellation stages and the clip on
``env_zero_tone``      Zero input, tones at full scale, half scale and 0.01, and a
                       constant sample of magnitude above one
``env_clip``           Clip levels 32767, 20000, 6000 and 40000 and clip off, applied
                       under traffic, with the transmit switch checked by ``windows``
``env_reset_traffic``  Reset of 3 cycles in traffic with the supply lagging 48 samples
                       and the settings applied again at edge 12 after reset
``env_applies``        An apply of every field under traffic, and two applies 6 lines
                       apart of which the second waits 20 edges
``env_refusals``       Writes refused to the applied bank, to the shadow-selected bank
                       with an apply held pending, and to the bank just replaced, an
                       accepted write to the free bank, delays out of range, unmapped
                       words, then both banks on air
``env_accuracy``       20,000 lines of OFDM at five levels and four settings, every code
                       within 3 LSB of the float path
``env_protect_end``    Writes to the bank that each of 34 applies replaced, swept from 12
                       to 28 edges after the apply command over both banks with ``try``:
                       refused when taken up to edge D + 20, accepted from D + 21,
                       each word read back
``env_found_applies``  Five applies of envelope settings with the supervisor running in
                       frozen mode and both CFR stages and the clip on, each found from
                       logged ``STATUS`` reads and the supply stream, each waiting for the
                       supervisor's cycle and one also for a drain, every supply and
                       transmit line equal to the model
=====================  ===================================================================

Results
-------

Every supply case passes against the design. The worst distance from the
float path was 0.86 LSB (``env_accuracy``), and 0.88 LSB in the model
self-check over three tables and four settings. The square root stays
within 1.86 units of 8 sqrt(S). Each case takes 5 to 12 s from generator to
post-check, apart from ``env_found_applies``, which took about 6 minutes, most
of it in the two searches for the drain edges (``cfr_path`` and
``env_found``).

Line and branch coverage
========================

``make coverage`` runs the unit tests and the top-level cases a second time
under Verilator with line and covergroup coverage on. The generator of a
test runs once, in the target ``$(BUILD)/test/NAME/prepared``, and each
coverage run takes the inputs that it wrote into its own folder under
``$(BUILD)/cov/run`` as hard links, or as copies where the two folders lie
on different file systems. No run may therefore write into a prepared file.
A coverage run waits for the preparation of its test but not for the test's
simulation, and runs beside it. A top-level coverage run sends the output
and supply dumps that its ``cmd.txt`` names to ``/dev/null``, because only
the post-check of ``make test`` reads them. A coverage build removes its
object files once its binary is linked. Verilator counts a point for every line and every branch of an
``if``, ``case`` or conditional expression. The points of every run are merged
and summed per unit folder of ``rtl/``. The merged report can list one
point several times, once for each testbench build that compiled its file,
and a point counts as hit when any of them was hit. The target is 90 % of lines and 90 %
of branches in every unit. A unit without branches is reported with "no
branches" in place of a figure, and the same holds for lines. A run that
fails under Verilator fails the target, as does a missing input. A unit run
passes only on the closing line of its testbench, as in ``make test``.

The runs in the table below are left out, for the reason given.

======================  ==================================================================
Run                     Reason
======================  ==================================================================
``loop_learn_wh``       About 20 million cycles, several hours under Verilator. The same
                        units run in ``loop_char_wh``, ``learn_mode_changes`` and the
                        engines' unit tests
``loop_learn_cfr``      About 20 million cycles, as ``loop_learn_wh``. The peak-cancellation
                        stages run in the ``cfr_*`` cases
``loop_learn_et``       About 21 million cycles, as ``loop_learn_wh``. The envelope unit runs
                        in the ``env_*`` cases
``loop_learn_subnyq``   The closed loop at R = 4, about as long as ``loop_learn_wh``. The
                        decimated observation must be covered by the shorter cases at R > 1
``loop_pa_step``        About 10 million cycles, for the same reason
``loop_diverge``        Eight capture cycles of the closed loop (11 minutes in the
                        simulator), for the same reason. The supervisor's rollback runs in
                        ``unit_sup`` and ``loop_unusable``
``learn_arctan``        About 6 million cycles, for the same reason. The same units run in
                        ``loop_char_arctan`` and ``learn_mode_changes``
``unit_*_macros``       The RTL is that of the same unit's behavioural build, and the macro
                        models lie outside ``rtl/``
======================  ==================================================================

A long run may also be left out where it adds nothing to the union of the
others. ``make cov-overlap`` reads the runs that ``make coverage`` left in
``$(BUILD)/cov`` and fails where one is missing or failed. It merges them
once with and once without each run of ``COV_CANDIDATES`` (by default
``learn_mode_changes``, ``learn_zero_tone``, ``learn_obs_faults`` and
``loop_char_wh``), and sums the lines and branches of every unit and the
hit cover bins both ways. A run adds nothing only where every sum and every
hit point and bin is the same without it. Runs that add nothing alone are
merged once more without all of them together, which must give the same
sums as well. A run left out on these grounds still runs in ``make test``.

The files below are left out of the figures. The checker modules hold
assertions, whose properties run in every test. The generated tables hold
data, one line per entry. Their values are checked through the units that
read them and against their generators (section "Self-check"). The list is
kept in ``dv/cov_exclusions.txt``, one reason a line. Every entry must match
a file or a unit folder of the merged data, and an entry ``FILE:FUNCTION``
must name a function of that file that holds a ``coverage_off`` region. An
entry that matches nothing fails the summary. Verilator gives the power
table package (``tdpd_pow_table.sv``) and the envelope table package
(``tdpd_env_tables.sv``) no point, so they have no entry.
Two functions of the configuration registers are excluded in the RTL by
Verilator's ``coverage_off`` comments, each with its reason. The reset values
are evaluated once at elaboration for a constant, and the range check is
called from a continuous assignment, whose function body Verilator does not
count. The structural multiplier of the actuator (``tdpd_act_mult.sv``) is
built without coverage by ``dv/cov_config.vlt``, so it has no point in the
data and no entry in the list. Its points are the lines of one
combinational block and the two sides of its per-bit row select, which every
product reaches. The coverage run of ``act_dbc_100m`` hit each of them
between 3.9 million and 1.5 billion times, and their counters took 59 % of
its CPU time.

=========================================  ==================================
File                                       Content
=========================================  ==================================
``rtl/sva/*``                              Bound checker modules
``rtl/common/tdpd_rsqrt_table.sv``         Generated reciprocal square root
``rtl/sup/tdpd_sup_log_table.sv``          Generated logarithm table
``rtl/act/tdpd_act_mult.sv``               Structural multiplier
=========================================  ==================================

The cover points of the next section are summed by the same target.

Functional cover points
=======================

The cover points are SystemVerilog covergroups in
``dv/tb/tdpd_tb_cover.sv``, which the top-level testbench instantiates beside
its checkers. They look only at the ports: every APB transfer that
completes, ``rst_n``, the transmit ``tvalid``, the supply stream
``m_axis_env`` and ``irq``. A point is
therefore counted when software could see it. A configuration is counted at
an apply once a later read of ``STATUS`` shows ``APPLY_PENDING`` low, or a
read of ``IRQ_STATUS0`` shows ``APPLY_DONE`` after software cleared it, and
it is the set of shadow values written before the apply command. An event is
counted when a read of its status, counter or interrupt status register
shows it, so a case that never reads the register does not count it. A
counter counts its event when a read returns a value other than the one
read before (zero after reset). Transmit traffic means a beat with
``tvalid`` high in the last 128 cycles. Adaptation counts as running from a
start or cold start command until a stop command, a reset, or a read of
``SUP_STATUS`` with ``RUNNING`` low.

The simulator of ``make test`` compiles the covergroups with the rest of the
testbench. ``make coverage`` builds the testbench with Verilator's user
coverage, reads the bins of every run from its coverage file and sums each
bin over all runs. Verilator's own figure of a covergroup is not used,
because it returns zero. The target fails when a bin has no hit and is not
listed in ``dv/cov_point_exclusions.txt`` with its reason, when an exclusion
names a bin that does not exist, and when the runs hold no covergroup data.

The cover points are listed in the table below. A bin name is
``group.coverpoint.bin``, and ``b[n]`` is the bin of value n.

===================================  =============================  =====================================
Cover point                          Bins                           Counted when
===================================  =============================  =====================================
``apply_group.act_order``            ``p1`` to ``p13``              Apply seen, ``ACT_ORDER``
``apply_group.act_memory``           ``m[0]`` to ``m[7]``           Apply seen, ``ACT_MEMORY``
``apply_group.act_lag``              ``lag[0]`` to ``lag[4]``       Apply seen, ``ACT_LAG``
``apply_group.act_lead``             ``lead[0]`` to ``lead[4]``     Apply seen, ``ACT_LEAD``
``apply_group.act_cross_order``      ``k1`` to ``k7``               Apply seen, ``ACT_CROSS_ORDER``
``apply_group.cfr_stages``           ``enabled[0]`` to              Apply seen, number of enabled CFR
                                     ``enabled[2]``                 stages
``apply_group.cfr_a_generators``     ``g1`` to ``g8``               Apply seen with stage A enabled,
                                                                    ``CFR_A_GENERATORS``
``apply_group.cfr_b_generators``     ``g1`` to ``g8``               The same for stage B
``apply_group.stat_carriers``        ``c1`` to ``c4``               Apply seen, ``STAT_CARRIERS``
``apply_group.mode_transition``      Six changes of ``SUP_MODE``    Apply seen that changes the mode
``apply_group.apply_kind``           ``structure_while_learning``,  Structure change while learning runs
                                     ``structure_while_stopped``,   under traffic, structure change while
                                     ``cfr_under_traffic``,         stopped, change of CFR settings only
                                     ``no_change``                  under traffic, apply that changes
                                                                    nothing
``start_group.start_mode``           ``frozen``, ``characterize``,  Start or cold start command while
                                     ``learn``                      stopped, with the mode of the last
                                                                    apply seen
``start_group.start_kind``           ``start_command``,             The same
                                     ``cold_start``
``event_group.supervisor_event``     ``commit``, ``accepted``,      ``SUP_COMMITS`` and the other
                                     ``baseline``,                  counters, ``SUP_STATUS`` flags,
                                     ``rolled_back``, ``frozen``,   ``STATUS`` or ``BANK_STATUS`` with a
                                     ``retry``,                     learned set unverified, the
                                     ``learning_stopped``,          supervisor and bank events in
                                     ``trip``, ``timeout``,         ``IRQ_STATUS0`` and ``IRQ_STATUS1``.
                                     ``saturated``,                 ``baseline`` is ``BASELINE`` read
                                     ``start_refused``,             low, and ``retry`` a capture cycle
                                     ``swap_refused``               state read while ``FROZEN`` is set
``freeze_group.freeze_reason``       Reasons 1 to 6                 ``SUP_STATUS.FREEZE_REASON`` read
``align_group.align_result``         ``ok`` and five reasons        Alignment ``STATUS`` read with done
                                                                    set
``capture_group.capture_result``     ``ok`` and four reasons        ``CAP_STATUS`` read with ``DONE`` set
``bank_group.bank_change``           ``swap_under_traffic``,        Swap command by traffic and running
                                     ``swap_without_traffic``,      state, and a new ``SUP_COMMITS``
                                     ``swap_while_running``,        value read under traffic
                                     ``commit_under_traffic``
``response_group.response``          ``read_ok``, ``write_ok``,     Every completed transfer. An error is
                                     ``unaligned``,                 classed by address in the order given
                                     ``unmapped_window``,           by the Registers section, and every
                                     ``unmapped_word``,             error of a unit window counts as
                                     ``read_only``,                 ``unit_refusal``
                                     ``out_of_range``,
                                     ``unit_refusal``
``response_group.error_window``      Windows 0x1 to 0xD             ``pslverr`` from a unit window
``reset_group.reset_context``        ``traffic``,                   First edge of a reset other than the
                                     ``apb_transfer``,              initial one, for each context that
                                     ``running``,                   holds, or ``quiet`` when none does
                                     ``apply_pending``,
                                     ``capture_armed``, ``quiet``
``reset_group.reset_length``         ``one``, ``few`` (2 to 4),     First edge after the reset
                                     ``many``
``reset_group.after_reset``          ``read``, ``write``, ``beat``  Setup phase or transmit beat in the
                                                                    first cycle after the reset
``irq_group.event_window``           Windows with events            ``IRQ_STATUS`` read with a bit set in
                                                                    the window's byte
``irq_group.irq_edge``               ``rise``, ``fall``             ``irq`` changes out of reset
``env_apply_group.env_enable``       ``off``, ``on``                Apply seen, ``ENV_ENABLE``
``env_apply_group.env_bank``         ``bank0``, ``bank1``           Apply seen, ``ENV_BANK``
``env_apply_group.env_delay``        ``lead_max`` (-1024),          Apply seen, ``ENV_DELAY``
                                     ``zero``, ``lag_max`` (3072)
``env_apply_group.env_fraction``     ``f0``, ``f1``, ``f63``        Apply seen, ``ENV_DELAY`` modulo 64
``env_apply_group.env_fir``          ``reset``, ``other``           Apply seen, ``ENV_FIR0`` to
                                                                    ``ENV_FIR7`` at or off their reset
                                                                    values
``env_apply_group.env_apply_kind``   ``under_traffic``,             Apply seen that changes an envelope
                                     ``without_traffic``            field, by traffic
``env_code_group.env_code``          ``constant``,                  Supply code with ET disabled equal to
                                     ``floor_clamp``,               ``ENV_CONST_CODE``, or with ET
                                     ``ceiling_clamp``              enabled equal to ``ENV_FLOOR`` or
                                                                    ``ENV_CEILING``
``env_table_group.env_table_write``  ``accepted``, ``refused``      Write to a listed word of the
                                                                    envelope window, by ``pslverr``
===================================  =============================  =====================================

A swap command while adaptation runs is counted as ``swap_while_running``
whatever the supervisor does with it. ``capture_armed`` means an arm written
to ``CAP_CONTROL`` whose end no read of ``CAP_STATUS`` has shown yet.

The envelope settings are counted at an apply seen, from the shadow values
of 0x400 to 0x43C written before the apply command. The fraction is
``ENV_DELAY`` modulo 64. Supply codes are judged against the active settings
only while no apply is pending and from 64 cycles after the last apply seen,
because the apply edge comes before software sees it. A code equal to an
active bound counts as clamped there, since the port cannot tell a clamped
code from a computed one of the same value. A floor counts only above zero
and below the ceiling, a ceiling only below 0xFFFF, and a constant code only
other than 0xFFFF.

The bins in the table below are left out of the target, for the reason
given. The list is kept in ``dv/cov_point_exclusions.txt``, one reason a
line.

==========================================  ===============================================
Bin                                         Reason
==========================================  ===============================================
``event_group.supervisor_event.saturated``  No top-level case is written to saturate an
                                            engine pass. The unit tests
                                            ``unit_pachar_saturate`` and
                                            ``unit_learn_saturate`` drive saturation at the
                                            engine ports instead
==========================================  ===============================================

Results
-------

The last run of ``make coverage`` in ``.ci/run`` hit 152 of the 153 bins,
and the excluded bin was the only one missed. Its summary had counted only
the last listing of a point that the merged report lists several times.
With that corrected, so that a point counts as hit when any listing was
hit, ``make coverage`` was run again on the same tree and gave 99.1 % of
lines and 98.3 % of branches over all units, the lowest unit being
``tdpd_coef`` for lines (97.0 %) and ``rtl/common`` for branches (93.4 %). The hits per cover point are
listed in the table below.

====================================  ====  ==============
Cover point                           Bins  Hit
====================================  ====  ==============
``align_group.align_result``          6     6
``apply_group.act_order``             13    13
``apply_group.act_memory``            8     8
``apply_group.act_lag``               5     5
``apply_group.act_lead``              5     5
``apply_group.act_cross_order``       7     7
``apply_group.cfr_stages``            3     3
``apply_group.cfr_a_generators``      8     8
``apply_group.cfr_b_generators``      8     8
``apply_group.stat_carriers``         4     4
``apply_group.mode_transition``       6     6
``apply_group.apply_kind``            4     4
``bank_group.bank_change``            4     4
``capture_group.capture_result``      5     5
``event_group.supervisor_event``      12    11, 1 excluded
``freeze_group.freeze_reason``        6     6
``irq_group.event_window``            10    10
``irq_group.irq_edge``                2     2
``reset_group.after_reset``           3     3
``reset_group.reset_context``         6     6
``reset_group.reset_length``          3     3
``response_group.response``           8     8
``response_group.error_window``       12    12
``start_group.start_mode``            3     3
``start_group.start_kind``            2     2
====================================  ====  ==============

Summed over the same runs without the five cases written for the cover
points, the earlier cases missed 14 bins. The table below gives the case
that now hits each of them.

=============================  ==============================================================
Case                           Bins it hits that the earlier cases missed
=============================  ==============================================================
``apply_modes``                ``characterize_to_frozen`` and ``characterize_to_learn``
                               transitions, ``running`` and ``apply_pending`` reset contexts
``reg_window_errors``          Errors of the actuator, engine and alignment windows
``align_curvature``            ``curvature`` alignment result
``loop_timeout``               ``timeout`` supervisor event
``learn_limit_stop``           ``commit`` and ``learning_stopped`` supervisor events,
                               ``rollbacks`` freeze reason, ``commit_under_traffic``
=============================  ==============================================================

Under Verilator the five cases took 0.2 s, 0.2 s, 4 s, 101 s and 133 s of
simulation. Under the simulator of ``make test`` their targets
``$(BUILD)/test/CASE/result`` took about 1 s for each static case, 6 to 13 s
for ``align_curvature``, 74 s for ``loop_timeout`` and 65 s for
``learn_limit_stop``, generation and post-check included, beside other runs
on a shared machine.

Checker assertions
==================

Each checker module in ``rtl/sva/`` is bound into its unit, so its
properties run in the unit test and in every top-level case that builds the
unit, and a fired assertion fails the test. A property is stated from what
the unit does at its interfaces, the transfers and events of its modports,
and not from an expression that the unit computes itself. A property that
restated such an expression would find only a fault on that one line. Where
a property needs state, the checker keeps a small reference of its own from
the interface events, as the table below lists.

====================  ==========================================  ==========================================
Checker               Reference state                             Kept from
====================  ==========================================  ==========================================
``tdpd_coef_chk``     Active index, last good index and held      The six operation pulses, write-back
                      operation                                   ``open`` and the structure change, by the
                                                                  rules of the bank operations
``tdpd_sup_chk``      Active set verified, firmware swap          Bank operation pulses, ``cmd_swap``,
                      waiting, capture result waiting for its     unit starts, ``busy`` and ``done``,
                      evaluate pass, cycles since a pass ended,   stops, trips, the window's events,
                      set measured or held without a verdict,     ``safe`` and the apply-pending bit
                      verdicts of the capture cycle, apply
                      pending since the safe point
``tdpd_learn_chk``    Block running, last tuple taken             Accepted start, ``done``, stop and the
                                                                  tuples taken from the aligned stream
``tdpd_pachar_chk``   Last tuple taken, block done since the      Accepted start, ``done``, stop, taken
                      last start, status read in flight           tuples and window requests
``tdpd_stat_chk``     Edge count, window sum of the transmit      ``m_axis_tx`` as the output tap shows it,
                      output, means of the windows that closed    and k and T of the active configuration
                      in the last four edges
``tdpd_align_chk``    Block open on the aligned stream            Accepted start, taken tuples and a tuple
                                                                  withdrawn at a stop
====================  ==========================================  ==========================================

The disable condition of a checker reads ``rst_n`` as it is after the edge,
so an attempt that starts at the last edge of a reset is not disabled, and
``$past`` at the first edge after reset reads the state from before it. A
property that compares values of two edges therefore also requires
``rst_n`` at the earlier edge, in its antecedent as ``rst_n`` or
``$past(rst_n)``, and so holds after a reset of one edge, the shortest
reset of the Ports section. The APB rules that hold ``pslverr`` and
``prdata`` against ``pready`` take ``rst_n`` as well, because ``pready`` is
gated by ``rst_n`` at a reset edge while the other two are still registered
values. The statistics checker does the same with a registered copy of
``rst_n`` in its disable condition and antecedents.
``reset_cut_transfer`` and ``reset_one_edge`` apply such resets.

Properties from interface behaviour
-----------------------------------

The properties below were written or rewritten in this form. The rule of
each is given in the interface specification, in the section of its unit.

============================  ====================  ==================================================
Property                      Checker               Rule
============================  ====================  ==================================================
a_tag_is_active               ``tdpd_coef_chk``     ``coef.tag`` is the reference's active index
a_output_is_active_bank       ``tdpd_coef_chk``     ``coef.coef`` is the bank that the reference names
                                                    active
a_verified_is_last_good       ``tdpd_coef_chk``     ``verified`` is high exactly when the reference's
                                                    active and last good indices agree
a_busy_is_held                ``tdpd_coef_chk``     ``busy`` is high exactly while the reference holds
                                                    an operation
a_active_never_written        ``tdpd_coef_chk``     No write reaches the reference's active bank
a_last_good_never_written     ``tdpd_coef_chk``     No write reaches the reference's last good bank
a_last_good_bank0_stable,     ``tdpd_coef_chk``     The reference's last good bank holds its set
a_last_good_bank1_stable
a_no_write_at_swap            ``tdpd_coef_chk``     A bank write other than the identity load of a
                                                    structure change leaves the tag unchanged
a_structure_keeps_operation   ``tdpd_coef_chk``     An operation that meets the identity load of a
                                                    structure change is held over it, not dropped
a_supervisor_arms_idle        ``tdpd_cap_chk``      The supervisor's arm always meets an idle unit
a_owned_while_running         ``tdpd_cap_chk``      A capture that starts while adaptation runs was
                                                    armed by the supervisor
a_safe_is_idle                ``tdpd_sup_chk``      At the safe point no unit that the supervisor
                                                    started is busy or was started in the cycle
                                                    before, no usable capture waits for its evaluate
                                                    pass, and eight cycles have passed since such a
                                                    pass ended, unless a stop, trip or timeout ended
                                                    the capture cycle
a_safe_is_verified            ``tdpd_sup_chk``      At the safe point no commit was issued since the
                                                    last confirm, rollback, swap or structure change,
                                                    no bank operation is held and no firmware swap
                                                    waits
a_safe_held_for_apply         ``tdpd_sup_chk``      Once an apply is pending at the safe point, no
                                                    unit is started until it takes effect, also
                                                    while a waiting firmware swap keeps the
                                                    supervisor off the safe point
a_one_verdict                 ``tdpd_sup_chk``      A capture cycle raises at most one ``ACCEPTED`` or
                                                    ``ROLLED_BACK`` event before the next arm or commit
a_accept_confirms             ``tdpd_sup_chk``      The ``ACCEPTED`` event follows a confirm, and every
                                                    confirm raises it
a_hold_once                   ``tdpd_sup_chk``      A set measured by an evaluate pass and left without
                                                    a verdict until the next arm was held, and no set
                                                    is held twice
a_hold_unverified             ``tdpd_sup_chk``      A set measured while an apply is pending is not
                                                    held
a_hold_ends_cycle             ``tdpd_sup_chk``      An engine pass starts only on a verified set that
                                                    no evaluate pass left without a verdict
a_no_take_idle                ``tdpd_learn_chk``    A tuple is taken only in a running block
a_ready_idle                  ``tdpd_learn_chk``    ``ready_learn`` is high only in a running block
a_no_take_after_last          ``tdpd_learn_chk``    ``ready_learn`` is low after the tuple with
                                                    ``last`` was taken
a_idle_not_busy               ``tdpd_learn_chk``    ``busy`` is high only in a block
a_busy_in_block               ``tdpd_learn_chk``    ``busy`` stays high in a block until ``done`` or a
                                                    stop
a_pad_after_last              ``tdpd_learn_chk``    The look-ahead pads only after the tuple with
                                                    ``last`` was taken
a_no_take_after_last          ``tdpd_pachar_chk``   ``ready_pachar`` is low after the tuple with
                                                    ``last`` was taken
a_no_take_after_stop          ``tdpd_pachar_chk``   ``ready_pachar`` is low from the cycle after a stop
a_done_event                  ``tdpd_pachar_chk``   Window event 0 is high exactly with ``done``
a_saturation_event            ``tdpd_pachar_chk``   Window event 1 is high exactly in the cycle in
                                                    which ``saturated`` rises
a_status_busy                 ``tdpd_pachar_chk``   ``STATUS`` bit 0 is ``busy`` of the cycle after
                                                    the request
a_status_saturated            ``tdpd_pachar_chk``   ``STATUS`` bit 1 is ``saturated`` of the cycle
                                                    after the request
a_status_block_done           ``tdpd_pachar_chk``   ``STATUS`` bit 2 shows a ``done`` since the last
                                                    accepted start
a_trip_set_by_window          ``tdpd_stat_chk``     A window that closes at edge j with its mean
                                                    above T sets the trip at edge j + 4, unless a
                                                    clear comes at that edge
a_trip_set_cause              ``tdpd_stat_chk``     The trip sets only at such an edge
a_first_marks_block           ``tdpd_align_chk``    ``first`` is high on the first tuple of a block
                                                    and on no other
a_stream_stable               ``tdpd_align_chk``    A tuple that the engines named by the take flags
                                                    did not take is held unchanged
============================  ====================  ==================================================

The swap proof holds a_tag_is_active, a_output_is_active_bank,
a_verified_is_last_good and a_busy_is_held against the same reference,
kept by its harness (section "Swap atomicity" of the formal proofs).

Each property was shown to fire on a copy of the tree outside the
repository with one fault planted in the RTL, or for a_apb_access_held in
the testbench's APB master, in the test given in the table below, while
the same test passes on the tree without the fault.
These faults are not rows of the mutant table. In every row the assertion
that fired is the row's property, which the log names by its scope in the
checker instance (``u_sup_chk.a_safe_is_idle`` and so on). The learning
checker also prints its own line, ``tdpd_learn_chk: NAME failed``.

============================  ================================================  ========================
Property                      Fault planted                                     Test
============================  ================================================  ========================
a_tag_is_active               A held operation is dropped, not executed, when   ``unit_coef``
                              the write-back closes
a_output_is_active_bank       The output set is selected by the last good       ``unit_coef``
                              index
a_verified_is_last_good       A confirm leaves the last good index as it was    ``unit_coef``
a_busy_is_held                The held operation is kept after it has run       ``unit_coef``
a_active_never_written        The shadow index is taken from the last good      ``unit_coef``
                              index
a_last_good_never_written,    A write-back beat is accepted into a protected    ``unit_coef``
a_last_good_bank0_stable,     shadow
a_last_good_bank1_stable
a_no_write_at_swap            A commit also copies the active bank into the     ``unit_coef``
                              shadow
a_structure_keeps_operation   An operation that arrives with a structure        ``unit_coef``
                              change is dropped, not held
a_supervisor_arms_idle        The supervisor sends its arm again without        ``capture_arm_start``
                              waiting for the capture unit to be idle
a_owned_while_running         The capture unit refuses a firmware arm without   ``unit_cap``
                              regard to ``running``
a_safe_is_idle                The unit wait of the halt path ends at once       ``unit_sup``
a_safe_is_verified            ``ctl.safe`` is formed without ``verified``       ``unit_sup``
a_safe_held_for_apply         The idle state starts a capture cycle while an    ``command_combinations``
                              apply waits at the safe point
a_one_verdict                 A set is rejected whether or not it is            ``unit_sup``
                              acceptable
a_accept_confirms             The ``ACCEPTED`` event also pulses for a held     ``unit_sup``
                              set
a_hold_once                   A set may be held while the recheck flag is set   ``unit_sup``
a_hold_unverified             A set may be held while an apply is pending       ``unit_sup``
a_hold_ends_cycle             A held set goes on to a characterization pass     ``unit_sup``
                              instead of the idle state
a_ready_idle,                 ``ready_learn`` is formed without the running     ``unit_learn_stop``
a_no_take_idle                states
a_no_take_after_last          ``ready_learn`` is formed without the last tuple  ``unit_learn_small``
                              flag
a_idle_not_busy               The engine goes from ``done`` back to the wait    ``unit_learn_small``
                              for tuples
a_busy_in_block               ``busy`` is low while the engine waits for        ``unit_learn_small``
                              tuples
a_no_take_after_last          ``ready_pachar`` is formed without the last       ``unit_pachar_sweep``
(PA engine)                   tuple flag
a_no_take_after_stop          ``ready_pachar`` is formed without the stop flag  ``unit_pachar_stop``
(PA engine)
a_done_event                  Window event 0 never pulses                       ``unit_pachar_sweep``
a_saturation_event            Window event 1 pulses at every saturation of a    ``unit_pachar_saturate``
                              block
a_status_busy                 ``STATUS`` bit 0 shows the block done flag        ``loop_char_arctan``
a_status_saturated            ``STATUS`` bit 1 shows saturated or block done    ``loop_char_arctan``
a_status_block_done           The block done flag is not cleared at a start     ``stat_trip_learn``
a_trip_set_by_window          The meter divides the window sum by 2^(k + 1)     ``unit_stat_meter``
a_trip_set_cause              The trip compares the held mean in every cycle,   ``unit_stat_meter``
                              not only after a window closes
a_first_marks_block           ``first`` marks the second tuple of a block       ``unit_align``
a_stream_stable               The stream pops a tuple without the learning      ``unit_align``
                              engine's ready
a_decimation_held             The capture unit takes the decimation from the    ``unit_cap``
                              configuration in every idle cycle, not at the
                              arm
a_apb_access_held             The testbench's APB master drives the read        ``reg_read_noise``
                              pattern on ``pwdata`` in every access cycle,
                              writes included
============================  ================================================  ========================

On the copy with the dropped held operation, the swap proof fails as well,
in its induction step at a_verified_is_last_good. A fault can break other
properties in the same run, and the operation dropped at a structure
change also fires a_busy_is_held at the same edge. a_decimation_held, which
takes ``$past(rst_n)`` in its antecedent, fired first about 300 cycles
before the testbench's reset of a running capture and again at edges far
from every reset. The master with the faulty ``pwdata`` fired
a_apb_access_held in the wait states of a write, while the reads of the
case, whose ``pwdata`` changes in every cycle, did not fire it.

a_pad_after_last was only rewritten to read the last tuple flag from the
stream, with its meaning unchanged, and no fault was planted for it. The
coefficient checker's a_swap_not_in_writeback, a_swap_takes_whole_shadow and
a_structure_at_safe_point read the output tag or the reference in place of
the unit's index register, with the same meaning.

The properties below still restate an expression of their unit and were
left as they are. The recheck flag is seen outside the supervisor only
through ``SUP_STATUS``, the recovery path properties are also the
properties of the recovery proof, whose induction depends on them, and the
histogram state and the solver's tap lag reach no interface. The window's
write lock is also checked at the interface, by a_window_write_refused_busy.

================================  ====================  ========================================
Property                          Checker               Expression restated
================================  ====================  ========================================
a_recheck_from_hold,              ``tdpd_sup_chk``      Set and clear of the recheck flag
a_recheck_cleared
a_halt_next, a_halt_wait_next,    ``tdpd_sup_chk``      Next-state arms of the sequencer
a_rollback_next,
a_bank_wait_next,
a_wait_ends_on_expiry
a_halt_wait_timer,                ``tdpd_sup_chk``      Timer loads of the sequencer
a_bank_wait_timer
a_window_write_idle               ``tdpd_pachar_chk``   Write lock of the window
a_hist_clear_state                ``tdpd_stat_chk``     State change of the histogram on a clear
a_refine_lag                      ``tdpd_align_chk``    Tap lag load of the solver
================================  ====================  ========================================

Planted faults
==============

The mutant table ``dv/mutants/mutants.tsv`` holds one-line faults (deliberate
test bugs) planted in the RTL, each with the test that must find it.
``make mutants`` runs every row, and ``make build/mutants/ID.verdict`` one
row. Each copies the tree to ``build/mutants/ID``, applies the row to the
copy, checks that the copy builds with slang, and makes the result file of
the row's test there. No generator reads the RTL, so the copy takes the
inputs that the test prepared on the unmutated tree (the target
``$(BUILD)/test/TEST/prepared``, a prerequisite of the row), and its make is
told not to prepare them again. Where that preparation failed, the copy
prepares its own. The verdict is read from that result and the test's
logs, as the table below gives. A row is killed only when its test fails by
a check, an assertion or the testbench's cycle watchdog. The log lines of a
compile error and of a run-time failure are given by the simulator's make
include, and make passes them to ``mutate.py``.

=====================  ======================================================
Verdict                Condition
=====================  ======================================================
``KILLED``             ``FAIL check`` with a post-check log free of a Python
                       traceback, or ``FAIL sim`` with an error or fatal
                       line of the run in the simulator log
``SURVIVED``           ``PASS``
``PREP_FAILED``        ``FAIL prep``, the inputs could not be prepared
``SIM_BUILD_ERROR``    ``FAIL sim`` with a compile or elaboration error in
                       the simulator log
``NO_FAILURE_IN_LOG``  ``FAIL sim`` with neither, such as a crash of the
                       simulator or a missing closing line
``CHECK_ERROR``        ``FAIL check`` with a traceback or without a log
``NOT_RUN``            No result file, or no verdict file at the report
``NO_BUILD``           The copy fails the build check with slang
``TIMEOUT``            Stopped by the wall-clock limit of 900 s
``LINE_GONE``,         The row's line cannot be found (section "Finding a
``AMBIGUOUS``          row's line")
=====================  ======================================================

Every verdict other than ``KILLED`` and ``EQUIVALENT`` fails the target,
except ``SURVIVED`` on a waived row. A verdict counts only where the row's
test passes on the unmutated tree. The report reads that test's result as
the same make graph ran it (``build/test/TEST/result``), so the unmutated
tree is not run a second time, and ``make mutants`` names those results as
prerequisites. A row whose test fails or did not run there fails the target,
whatever its verdict. ``mutate.py run`` reads the same folder, which ``make
test`` must have filled from the same tree.

A row whose waiver begins with "equivalent" names an eqy proof under
``formal/mutants/``. When its test passes, the proof is run on the same copy
with a limit of 3,600 s, and the row passes only if the proof does. At most
two rows may be waived without a proof, and these are M05 and M14.

The proofs run in every ``make mutants``. On the shared machine, beside other
jobs, they took the times in the table below (``mutate.py run`` with two to
four jobs).

=====  =================================  ========
Row    Proof                              Time
=====  =================================  ========
M04    ``m04_cfr_stage.eqy``              1,229 s
M06    ``m06_cfr_stage.eqy``              1,217 s
M36    ``m36_cfr_halfband.eqy``           171 s
M39    ``m39_align_refine.eqy``           201 s
M42    ``m42_stat.eqy``                   400 s
M54    ``m54_act_sum.eqy``                22 s
=====  =================================  ========

Drawing rows
------------

``mutate.py draw FILES --count N --seed S`` lists every line of the files
that the script's fixed operator list can change, shuffles the list with
``shuf`` and takes N lines, half of them control and half datapath by the
script's rule. The random source of ``shuf`` is a SHA-256 hash chain of the
seed, because a seed string repeated as text makes ``shuf`` draw
neighbouring lines. ``--only FILE=REGEX`` and ``--exclude FILE=REGEX`` limit
the lines of one file, and a line that is already in the table, by its number
or by its text, is never drawn again.

The rows M35 to M46 were drawn with seed 2612 from the lines given in the
table below. The CFR draw leaves out the stage's delay line, which holds the
earlier rows M04 to M06. M45 and M46 were drawn in a second draw on the
supervisor with the acceptance level and the recheck of a doubtful set. The
rows M47 to M52 were drawn in one draw with seed 3107 over the envelope unit
and the files of its register and CFR hooks, taken whole, so a row may fall
outside the envelope lines of those files, as M49 does. The rows M53 to M56
were drawn with seed 2112 over the four files of the actuator lane. That
draw leaves out the generate loops, the elaboration checks and the sizing
functions of the adder trees, which only shape the structure.

The rows M57 to M62 were drawn over the lines that release 1.2 changed in
``rtl/cap``, ``rtl/align``, ``rtl/sup``, ``rtl/pachar``, ``rtl/learn``,
``rtl/stat`` and ``rtl/regs``. The script draws over whole files, so it was
given the 24 changed files, and a row was kept only where its line differs
from release 1.1. The rows on other lines were dropped and drawn again with
the next seed, from seed 1200 up to seed 1211, until three control and three
datapath rows lay on changed lines.

======================  =======================================================  ====  =======
Rows                    Lines drawn from                                         Rows  Control
======================  =======================================================  ====  =======
M35 to M38              ``rtl/cfr/*.sv``, without the delay line and the         4     2
                        settings that travel with the beat in the stage
M39, M40                ``rtl/align/tdpd_align_refine.sv``                       2     1
M41                     Lines of ``delay_hold``, ``keep_holds`` and              1     1
                        ``apply_seen`` in ``tdpd_align.sv``, and of
                        ``delay_hold``, ``jump`` and ``follow`` in
                        ``tdpd_align_solve.sv``
M42 to M44              ``rtl/stat/*.sv``                                        3     1
M45, M46                Verdict lines: bounds, acceptance and recheck in         2     1
                        ``tdpd_sup.sv``, the verdict signals in
                        ``tdpd_sup_seq.sv``, and the references, the
                        verdict level and the recheck flag in
                        ``tdpd_sup_state.sv``
M47 to M52              ``rtl/env/*.sv`` without the generated tables,           6     3
                        ``rtl/regs/tdpd_regs_cfg.sv`` and
                        ``rtl/cfr/tdpd_cfr.sv``
M53 to M56              ``tdpd_act_lane.sv``, ``tdpd_act_mult.sv``,              4     2
                        ``tdpd_act_csa.sv`` and ``tdpd_act_sum.sv`` in
                        ``rtl/act/``, without generate loops, elaboration
                        checks and sizing functions
M57 to M62              Changed lines of release 1.2 in the 24 changed files     6     3
                        of ``rtl/cap``, ``rtl/align``, ``rtl/sup``,
                        ``rtl/pachar``, ``rtl/learn``, ``rtl/stat`` and
                        ``rtl/regs``
======================  =======================================================  ====  =======

Finding a row's line
--------------------

Other work moves the lines of the RTL, so a row is found by its text and not
by its number alone. The text must lie within 300 lines of the recorded
number. A text that occurs once in the file is taken where it has moved to.
A repeated text is told apart by its rank among the copies in the file as it
was committed with the row, and only while the number of copies is the
same. Otherwise the row fails as ``LINE_GONE`` or ``AMBIGUOUS``, and its
line number must be set again by hand. A row leaves the table only when it
no longer builds or its line is gone. ``mutate.py locate`` finds every row
without running a test, which is the check to make after a merge.

Results
-------

The table holds 53 rows. Row M37 (``tdpd_cfr_gen.sv``) left it because
its line is gone, since the slot read of the generator takes its index
modulo eight. Rows M23 and M24 (``tdpd_act_lane.sv``) left it for the same
reason, because the lane adds the half steps of both roundings in its adder
trees and the two lines that added them are gone, and row M53
(``tdpd_act_sum.sv``) left it because its copy does not build. The last
runs of ``python3 dv/mutants/mutate.py run`` over every row gave 33 killed, 6 proved equivalent (M04, M06, M27, M36, M39 and
M42), 2 waived (M05 and M14) and none failed. The rows M35 to M46 and their
results are listed below. These runs counted any failure of the test as a
kill, and each kill below was confirmed by hand in the test's log as a
failed check or assertion. Since the verdict reads the log, only row M08 has
been run again, and its assertions in the coefficient checker killed it. The
table as a whole has not been run again. The rows M47 to M52 were each run
once with the command of the target ``$(BUILD)/mutants/ID.verdict``
(``mutate.py one``), and every one was killed by a failed check in its
test's log, the test passing on the unmutated tree. M22, on the moved line
of the lane's gain limit, and M53 to M56 were run the same way after the
lane's stages were rebalanced. M22, M55 and M56 were killed by failed
output checks of ``unit_act``, M54 survived and is proved equivalent, and
M53 did not build. The rows M57 to M62, drawn over the release 1.2 changes,
were each run once with the target ``$(BUILD)/mutants/ID.verdict``, and the
row's test was made on the unmutated tree beside them
(``build/test/TEST/result``), where each passed. Every one of the six was
killed by a failed check or assertion in its test's log. M57 fired the
supervisor checker's a_safe_is_idle, M58 fired the testbench's capture read
checks and the alignment checker's a_req_in_capture, and M59 to M62 failed
the output checks of their testbenches.

The whole table was then run in ``.ci/run`` on the release 1.2 tree: 44
killed, 6 proved equivalent, M05 and M14 waived, and M27 and M57 found
their lines gone. M27's line of the capture sequencer went with its
release 1.2 rework, and M57's line with the move of the supervisor's power
check into the done cycle, so both rows left the table, and the proof of
M27 with its row. One row was drawn in place of M57 in the same way, with
seed 1212, the first after 1211 whose draw fell on a changed line. M63
survived ``unit_align_decim``: it ties the issue input of the y reference
interpolator high, which feeds only the valid and side outputs that the
stream leaves open, and ``m63_align_stream.eqy`` proves the interpolator's
samples unchanged on a wrapper that exposes them as the stream uses them.

=====  ==================================  ========  ==============================================
Row    File                                Kind      Result
=====  ==================================  ========  ==============================================
M35    ``rtl/cfr/tdpd_cfr_pulses.sv``      control   Killed by ``unit_cfr_stage_reset``
M36    ``rtl/cfr/tdpd_cfr_halfband.sv``    control   Proved equivalent (``m36_cfr_halfband.eqy``)
M38    ``rtl/cfr/tdpd_cfr_clip.sv``        datapath  Killed by ``unit_cfr``
M39    ``rtl/align/tdpd_align_refine.sv``  control   Proved equivalent (``m39_align_refine.eqy``)
M40    ``rtl/align/tdpd_align_refine.sv``  datapath  Killed by ``unit_align_balance``
M41    ``rtl/align/tdpd_align.sv``         control   Killed by ``unit_align_hold``
M42    ``rtl/stat/tdpd_stat.sv``           control   Proved equivalent (``m42_stat.eqy``)
M43    ``rtl/stat/tdpd_stat_fft.sv``       datapath  Killed by ``unit_stat_spectrum``
M44    ``rtl/stat/tdpd_stat_bfly.sv``      datapath  Killed by ``unit_stat_spectrum``
M45    ``rtl/sup/tdpd_sup_state.sv``       control   Killed by ``sup_cold_reference``
M46    ``rtl/sup/tdpd_sup_state.sv``       datapath  Killed by ``unit_sup``
M47    ``rtl/regs/tdpd_regs_cfg.sv``       control   Killed by ``env_refusals``
M48    ``rtl/env/tdpd_env_table.sv``       control   Killed by ``unit_env_window``
M49    ``rtl/regs/tdpd_regs_cfg.sv``       control   Killed by ``unit_regs``
M50    ``rtl/env/tdpd_env_delay.sv``       datapath  Killed by ``unit_env_sweep``
M51    ``rtl/env/tdpd_env_table.sv``       datapath  Killed by ``unit_env_window``
M52    ``rtl/env/tdpd_env_delay.sv``       datapath  Killed by ``unit_env_mixed``
M54    ``rtl/act/tdpd_act_sum.sv``         control   Proved equivalent (``m54_act_sum.eqy``)
M55    ``rtl/act/tdpd_act_lane.sv``        datapath  Killed by ``unit_act``
M56    ``rtl/act/tdpd_act_lane.sv``        datapath  Killed by ``unit_act``
M58    ``rtl/align/tdpd_align_plan.sv``    datapath  Killed by ``unit_align_decim``
M59    ``rtl/align/tdpd_align_plan.sv``    control   Killed by ``unit_align_decim``
M60    ``rtl/cap/tdpd_cap_seq.sv``         control   Killed by ``unit_cap``
M61    ``rtl/pachar/tdpd_pachar_fwd.sv``   datapath  Killed by ``unit_pachar_observed4``
M62    ``rtl/learn/tdpd_learn_grad.sv``    datapath  Killed by ``unit_learn_observed4``
M63    ``rtl/align/tdpd_align_stream.sv``  control   Proved equivalent (``m63_align_stream.eqy``)
=====  ==================================  ========  ==============================================

M35 resets the flag that holds the cancellation sum at zero in the first
cycle after a reset. After a reset of one cycle with pulses playing, the
products left in the generators' last registers are then subtracted from a
beat that the reset cleared. The clip sets the samples of that beat to zero,
so the fault is seen only at the stage outputs, which the interface
specification defines for every beat (Crest factor reduction, "Pulse
playback and subtraction"). ``unit_cfr_stage_reset`` covers it. It drives
the CFR unit through resets of one to three cycles with both stages
cancelling peaks, some of them with the pulse tables written again after the
reset and some with the zero tables that the reset leaves. It compares the
stage A and stage B outputs of every beat and the unit output with the
transaction-level model (``dv/model/tdpd_model/cfr.py``), which runs each
stretch between resets from zero history. It fails when no pulse reaches a
beat that is not valid. The testbench reads the stage outputs through the
hierarchy (``stage_out`` of ``tdpd_cfr``), so a change of that name breaks
its build.

M45 leaves ``BEST_KNOWN`` set at a cold start. The baseline capture that
follows a cold start sets both references either way, so the fault is seen
mainly in the status between the cold start and that capture, which
``unit_sup`` does not read. ``sup_cold_reference`` covers it. In
frozen-mode cycles with short captures it issues a cold start from reset
and a second one with a best NMSE held. After each it reads ``SUP_STATUS``
at once (``RUNNING`` and ``BASELINE`` set, ``BEST_KNOWN`` clear) and
``SUP_BEST_NMSE`` (0x7FFF), as the interface specification gives
(Supervisor, "Commands" and "Verification and baseline"), and then polls for the
baseline capture, which must set ``BEST_KNOWN``, clear ``BASELINE`` and load
a negative NMSE. The transmit output is compared with the model throughout.

The proof of M42 black-boxes the meters, the spectrum, the histogram and the
counters in both designs and compares the rest of the unit.

The proofs of M04 and M06 black-box the halfband filter and the peak search
in both designs, because both faults lie in the body of the CFR stage, and
fold the multiplexer trees that ``memory_map`` builds for the constant read
addresses of the delay line before the design is partitioned. The strategy
is unchanged (``sat``, depth 5). The proof of M04 then has 210 partitions in
place of 2,377 and passed in 335 s of CPU time, and that of M06 in 322 s,
both on the shared machine at a load of about 30. The proof of M04 as it
was before, run beside them, had used 450 s of CPU time with 314 of its
partitions done when it was stopped. A copy of the stage whose
reset skips the last register of the delay line was run through the proof of
M04 as a control, and eqy left one partition of the delay line unproved and
exited with 2, which fails the row.

M49 marks every apply as a structure change, which lies outside the
envelope lines of the register file. With the identity set active and
adaptation stopped, as in the envelope cases, the extra structure change
leaves the output unchanged, so the row is given to ``unit_regs``, which
checks the flag of a plain apply.

Continuous integration
======================

``bash .ci/run`` is the CI entry point. It runs as root on a clean clone and
installs what it uses. After ``apt-get update`` it installs make and
python3, and then makes a virtual environment in ``build/venv`` with the
``python3`` that ``PATH`` gives. Where that interpreter cannot make one,
because Debian ships venv and ensurepip apart, the packages ``python3-venv``
and ``pythonX.Y-venv`` are installed first. The Python packages of the table
below go into the environment at fixed versions, so that a new release
changes no figure and no document check. docutils 0.23 refuses the
``\Big`` of the alignment formulas in the specification.

==========  =======  ==================================================
Package     Version  Used by
==========  =======  ==================================================
NumPy       2.4.6    Model, case generators and post-checks
SciPy       1.17.1   Welch spectrum of the closed-loop post-checks
docutils    0.19     Document check of ``make lint``
Pygments    2.20.0   Code blocks of the documents
==========  =======  ==================================================

The environment's ``bin`` folder is put first on ``PATH`` and ``PYTHON``
names its interpreter, so every Python step of make, of the coverage
summary and of the planted faults runs from it. The proof tools start their
own interpreters by absolute path, which the environment does not change.

``.ci/run`` then makes the goal ``ci`` with ``-k -j$(nproc)``. Its
prerequisites are the goals ``ci-first``, ``test``, ``coverage``,
``formal``, ``mutants``, ``lint`` and ``elab`` (``CI_GOALS`` of the
Makefile), so the tests of CI are those of ``make test`` and each goal reads
its own summary. The run fails when any summary fails, and ``-k`` lets every
other goal finish first. The goal ``ci-first`` holds the heads of the
longest chains, in the order below, and make starts them first.

#. The model self-check and the generated-file checks (section
   "Self-check"), which are short.
#. The coverage build of the top-level testbench.
#. The long cases, in the order of ``LONG_CASES``, the longest first as far
   as earlier runs measured them.
#. The coverage runs of the long cases that coverage keeps.
#. The planted faults with an equivalence proof, and the SymbiYosys proofs.
#. The coverage builds of the unit testbenches.

The other tests, coverage runs and planted faults follow. In one pass over
its goals make starts every target that is ready, in the order listed and
waiting for a free job slot at each, and it takes up a target whose
prerequisites were still running only in its next pass. Every run after the
long cases therefore waits for the coverage build of the top-level
testbench, the proofs and the unit coverage builds included. Where those
did not wait, they took the job slots that the build's compiler runs handed
back, and in a CI run of the tree before release 1.2 on eight cores the
coverage runs of the long cases had not started 25 minutes after their
binary was linked. A test prepares its inputs in a target of its own, so
every run and preparation other than the heads also waits for the
preparations of the long cases, and the long cases start as soon as their
inputs are ready. The first pass then ends once the heads have started, and the coverage runs of the
long cases start as soon as their binary is built, ahead of the short runs,
which fill the cores beside the long cases. The C++ compiles of a coverage
build take their job slots from make. The test of a planted fault runs in a
make of its own without the calling make's flags, because those would carry
variables such as ``BUILD`` into the copy.

The closed loop at R = 4 (``loop_learn_subnyq``) is one of the long cases,
in the order ``loop_learn_wh``, ``loop_learn_cfr``, ``loop_learn_et``,
``loop_learn_subnyq``, ``loop_pa_step``, ``learn_arctan``,
``loop_diverge``, ``learn_mode_changes``, ``learn_zero_tone``,
``learn_obs_faults`` and ``loop_char_wh``. In the CI run of the tree before
release 1.2, ``loop_learn_wh`` took 1,665 s of CPU time, ``loop_learn_cfr``
1,642 s, ``loop_pa_step`` 646 s, ``learn_arctan`` 369 s, ``loop_diverge``
358 s, ``learn_mode_changes`` 351 s, ``learn_zero_tone`` 194 s,
``learn_obs_faults`` 166 s and ``loop_char_wh`` 123 s. Coverage leaves the
closed loop at R = 4 out, as it does the other closed loops (section "Line
and branch coverage").

Every recipe line of the run goes through ``dv/timed_shell.sh`` (make's
``JOB_TIMES``), which appends its wall, user and system seconds and its
target to ``build/ci-jobs.log``. At the end ``dv/job_times.py`` sums the log
by kind of job and prints the 30 jobs of most CPU time, and ``.ci/run``
prints the wall time of the run and its CPU time, user and system, with
every child process included. The CPU time of a job counts the processes of
its recipe and their children, so that of a planted fault includes the make
of its test in the copy.

While make runs, ``.ci/run`` samples the disk space of ``build/`` once a
minute with ``dv/disk_usage.py`` into ``build/ci-disk.log``, with one more
sample at the end, and prints the peak and the final space of each kind of
job (tests, coverage builds, coverage runs, planted faults, proofs and the
simulator's cache). A file with several hard links counts once, in the
first of those folders. A log without a sample, or with a line that cannot
be read, fails the run.

The disk of a run is kept down in four ways. Coverage runs and planted
faults take the prepared inputs of their test as hard links, coverage runs
send their unread dumps to ``/dev/null``, each coverage build removes its
object files once its binary is linked, and each planted fault removes the
simulator's cache of its copy once its test has ended. In that CI run, at
40 minutes, the object files of 17 of the 18 coverage builds held 3.3 GB,
the prepared inputs that 85 coverage runs would have copied 0.56 GB, and
the whole ``build/`` folder 10.2 GB, with the closed-loop cases still
running. Copying the 768 MB of inputs of ``loop_learn_wh`` took 0.8 s of
system time, and linking them 0.02 s. A closed-loop case writes about
760 MB of stimulus and as much dump, which its post-check reads, so both
stay. No run of ``.ci/run`` with these changes has been made, so the peak
of a whole run is not yet measured.

The testbench was measured for waste before any change to it. Loading the
21.7 million transmit lines of ``loop_learn_wh`` alone, in a scratch
testbench of the stream reader, took 7.0 s of CPU time in the simulator,
against 1,665 s for the whole case in the CI run. The observation path alone, with the
32-tap interpolator, the Wiener-Hammerstein PA and noise on, took 0.21 s
for 200,000 cycles, about 1 us a cycle against 90 to 130 us a cycle for a
top-level case. ``learn_set_change`` with assertions and then cover
statements dropped by the simulator's options took 67 to 88 s of user time,
within the spread of 62 to 82 s of two runs of the full build on the
loaded machine. In the coverage run of ``act_dbc_100m`` under Verilator,
72 % of the time samples (``perf``) fell in ``tdpd_act_mult``, 17 % in the
merged top-level code and under 1 % in the testbench's own classes and
cover groups. The testbench was therefore left as it is, and its result
files did not change.

The coverage builds now leave ``tdpd_act_mult`` out of line and branch
coverage (section "Line and branch coverage"). The table below gives the
user time of two top-level coverage runs with each binary, each measured
once beside other work on the machine. The coverage data of each pair
differ only in the five
lines and their branches of ``tdpd_act_mult.sv``, and every cover bin has
the same hit or miss. The multiplier's own logic still takes 47 % of the
time samples of ``act_dbc_100m``.

====================  ======================  ===============  ======
Run                   Multiplier counted (s)  Not counted (s)  Change
====================  ======================  ===============  ======
``act_dbc_100m``      45.8                    19.0             -59 %
``learn_set_change``  409.6                   170.1            -58 %
====================  ======================  ===============  ======

The coverage build of the top-level testbench took 551 s of CPU time with a
peak of 4.6 GB of memory before the change and 403 s after, each at
``-j 2``. The coverage build of the actuator's testbench, which the CI run
above lost to the machine's out-of-memory killer, was built after the
change with a peak of 2.6 GB, and ``unit_act`` passed under it.

The simulator's profile option records the values of every signal at each
edge of the profile clock (``tdpd_tb.clk``) and gives no split of CPU time.
It took ``act_dbc_100m`` from about 12 s to 569 s of user time, so the
profile of a shortened ``loop_learn_wh`` (1,500,000 cycles) was stopped
after 5 minutes at 14,500 cycles a minute.

Every test leaves a result file in its folder (``build/test/TEST/result``),
whose first word is ``PASS`` or ``FAIL``. The lines that it can hold are
listed in the table below.

=========================  =====================================================
Result                     Meaning
=========================  =====================================================
``PASS``                   The test passed
``FAIL prep``              The generator of the test's inputs failed
``FAIL sim``               The simulation did not build, stopped, fired an
                           assertion or the cycle watchdog, or its log lacks the
                           testbench's closing line
``FAIL check NAME ...``    The named checks of the post-check or self-check
                           failed
``FAIL check``             A check without names failed, or the check command
                           ended without its closing line
=========================  =====================================================

A check command names its failed checks on the last line of its log,
``CHECK LABEL FAIL NAME ...``, and ``check_case.py`` gives the case as the
label. Any other last line, such as that of a crash, gives plain ``FAIL
check``. The post-check of a top-level case and ``model_subnyquist_delay``
name their checks, and the other self-checks and the post-checks of unit
tests give no names.

The test summary, of ``make test`` and of the goal ``ci``, is given every
test of the run by name. Each line of ``dv/known_issues.txt`` holds a test,
one of its checks and the reason, and a test can have several lines. A
listed test fails as listed, and does not fail the run, only when its result
is ``FAIL check`` with names and every name is listed for that test. The
summary then prints each waived check with its reason. Every other failure
of a listed test fails the run as for any other test, whether it is ``FAIL
prep``, ``FAIL sim``, plain ``FAIL check``, a failed check that is not listed
or a missing result file, which means that the test did not run. A listed
check that passes is reported, so that it can be taken off the list,
and an entry whose test is not in the run fails the summary. The entry
``coverage target`` is the exception, because it holds the reason of a unit
below the coverage target and the coverage summary reads it.

The set-up part of ``.ci/run``, ``make lint``, ``make elab``, ``unit_coef``
and ``cfr_zero`` were run on a clean clone with an empty ``HOME``, once with
the default ``PATH`` (pyenv's Python 3.11.7) and once with
``PATH=/usr/local/sbin:/usr/local/bin:/usr/sbin:/usr/bin:/sbin:/bin``
(Debian's Python 3.13.5), and passed both times.

``.ci/run`` was run whole twice, each time on a clean clone with an empty
``HOME`` on a machine of eight cores, and passed both times. The first run,
with the default ``PATH``, was on the tree before the layout scripts of the
actuator and the learning engine as whole units were added. It took 1,473 s
of wall time and 10,368 s of CPU time (user 9,750 s, system 618 s). The
second run, on the released tree with Debian's Python from ``PATH``, took
3,500 s of wall time and 25,360 s of CPU time (user 24,138 s, system
1,222 s). No test changed between the two runs, and the figures of every
closed-loop case were the same, so the 2.4 times more CPU time comes from the
speed of the machine, which neither run measured. In the second run the
longest case, ``loop_pa_step``, took 2,332 s from its first file to its
result, ``loop_learn_cfr`` 1,819 s and ``loop_learn_wh`` 1,656 s, and the
longest coverage run, ``learn_mode_changes``, 1,560 s. At the second run's
speed, the CPU time alone would take about 211 minutes on two cores, more
than the 120-minute limit of a CI run, and at the first run's speed about 86
minutes.

A third run of the release 1.0 tree, on a clean clone of it with Debian's
Python from ``PATH`` and other work on the machine, passed in 3,733 s of
wall time and 14,383 s of CPU time (user 13,513 s, system 870 s). The
release 1.1 tree, with the envelope cases, ``loop_learn_et`` and the
envelope coverage and planted faults, passed on a clean clone in the same
way in 2,506 s of wall time and 18,938 s of CPU time (user 17,803 s, system
1,134 s): 225 tests passed and none failed, coverage 99.3 % of lines and
98.5 % of branches with 172 of 173 cover bins hit, every proof passed, and
39 planted faults were killed, 6 proved equivalent and 2 waived.

No run of ``.ci/run`` restricted to two cores has finished yet. Such runs
are made on a clean clone with an empty ``HOME`` under ``taskset -c 0,1``,
so that ``nproc`` gives 2, beside other work on the eight cores of the
shared machine. The first stopped when the machine's disk filled up. The
second was stopped after 38 minutes, on the tree before the long cases
waited for their own preparations, because make had left the long cases
until every short run had started. In those 38 minutes, at a load average
of 4 to 11, its finished jobs had used 4,329 s of CPU time by the job log:
1,662 s in 149 coverage runs, 1,557 s in the 18 coverage builds, 582 s in
the six SymbiYosys proofs (455 s of them in ``tdpd_sup_recovery.cover``),
405 s in the 202 preparations and 124 s in 31 tests.

The tree with the re-pipelined actuator and learning engine was run once
more, on a clean clone with an empty ``HOME`` under ``taskset -c 2-7``, so
that ``nproc`` gave 6, beside a two-core run and an equivalence check. It
was stopped after 70 minutes, when the work on the tree had to end, with
173 jobs finished and none failed: 42 of the 228 tests, 123 coverage runs,
lint, elab and four of the six proofs. Its job log then held 21,052 s of
CPU time, 9,629 s of it in tests and 7,745 s in coverage runs. The three
closed-loop cases took 2,073 to 2,269 s of CPU time each, against about
1,100 to 1,300 s on the tree before, because every top-level simulation
now carries the larger actuator and learning engine. The two-core run
beside it was stopped after 41 minutes, once it was clear that it could
not end in time.

The present tree was run on a clean clone with an empty ``HOME`` on the
eight cores of the machine, with synthesis, layout and gate-level runs of
the block beside it. It passed in 4,145 s of wall time and 29,691 s of CPU
time (user 28,911 s, system 780 s): 13,454 s in 283 tests, 12,302 s in 262
coverage runs, 1,904 s in 19 coverage builds, 963 s in 53 planted faults,
524 s in preparations and 409 s in the proofs. The four closed loops took
1,621 s (``loop_learn_wh``) to 1,853 s (``loop_learn_subnyq``) of CPU time
each, and the disk of ``build/`` peaked at 14.9 GB, 12.1 GB of it in the
tests' folders. The test summary counted 277 passed and 0 failed, with six
tests failing only their listed checks, coverage reached 99.2 % of lines and
98.5 % of branches with 214 of 215 cover bins hit, every proof passed, and
the planted faults gave 44 killed, 7 proved equivalent and 2 waived. No run
restricted to two cores was made: at 29,691 s of CPU time it needs about
250 minutes on two cores.
