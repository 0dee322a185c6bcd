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
