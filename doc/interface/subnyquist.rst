Sub-Nyquist observation
=======================

Function
--------

The observation ADC can sample the PA output at 1474.56/R Msps with
R = 2, 4 or 8, below the Nyquist rate of the PA output, whose spectrum the
PA's nonlinearity spreads to several times the bandwidth of the carrier.
The ADC has the analog bandwidth of the PA output and no anti-alias
filter, so every sample is an exact sample of the PA output at its
instant, and only its spectrum aliases. The block captures u and y at full
rate, observes the PA output at one instant in R, moves u and y_c to those
instants, and forms the error of both engines at the observed instants
only. No unit is added, and the transmit path does not change.

At R = 1 the block behaves as before, bit for bit, with one exception. The
supervisor checks the observation power on the capture's own energy sum,
before it starts the alignment, at every R. The changes at R > 1 are listed
in the table below with the sections that define them.

==============  ===========================================================  ============================
Unit            Change at R > 1                                              Section
==============  ===========================================================  ============================
Capture         One beat every R cycles, first beat in a window of R         Capture, "Decimated
                cycles, J = L / R + 4 ADC samples written, n_0 reported      observation"
Alignment       Correlation over the observed positions, u and y moved to    Alignment, "Decimated
                the observation instants, ``observed`` flag on each tuple    observation"
Engines         Error zero where the flag is low                             Estimation engines
Supervisor      Evaluate sums over the observed tuples                       Supervisor, "Capture cycle"
Statistics      Observation tap takes valid beats only, bins at the ADC      Statistics, "Observation
                rate                                                         tap at R > 1"
==============  ===========================================================  ============================

Decimation and apply
--------------------

``OBS_DECIMATION`` holds r = log2 R, 0 to 3, and is 0 after reset. It is a
mode field. It is written into its shadow register and applied with the
other fields at the safe point (Registers section, "Configuration apply").
A capture copies it at the arm, and the alignment takes it from the
capture, so a capture and every pass over its block use one R. Firmware
sets the ADC to the same rate. An ADC at another rate breaks the beat rules
of the capture, and every capture aborts with ``CAP_OBS_MISS``.

An apply of ``OBS_DECIMATION`` meets learning as every apply does. While an
apply is pending, the capture cycle that runs verifies or rolls back the
active set and makes no commit, and an apply that becomes pending during an
engine pass suppresses the commit of that pass. The safe point therefore
comes within one capture cycle, also while every learn cycle commits a set
(Supervisor section, "Idle state and safe point"). The CFR stages stop
allocating peaks only once the supervisor is at the safe point, so an
apply drops peaks for at most 32 cycles (CFR section, "Configuration
changes and drain"). After the apply, the next usable capture is a baseline
of the active set at the new R, the PA model is not ready until it has been
characterized again, and both alignment holds are released, so the first
correlation at the new R acquires delay and phase afresh.

Steps and target
----------------

An engine pass takes as long at every R, but a block carries only B / R
errors, so a pass at the same steps moves the weights less. The step
exponents are lowered at R > 1, by up to log2 R, to make up for it. They are
registers of the engine windows, are not part of an apply, and can be
written only while adaptation is stopped (Estimation engines section), so
firmware that changes R stops adaptation, writes the steps for the new R,
applies and starts again. An apply of ``OBS_DECIMATION`` while learning runs
keeps the steps as they are.

The table below gives the step vectors for R = 4 at order 13 and memory 3
of the actuator and the PA model, without cross terms, as values of the
``STEP`` registers. Each value applies to every memory tap. The learning
exponents are those of the closed loop at R = 1 (4 for k = 0, 3 above)
less log2 R = 2. The PA exponents are those of R = 1, because 3 is the
least that the PA ``STEP`` register accepts.

=====================  ==================================  ==============================
Engine                 ``STEP`` slots                      Exponent at R = 4
=====================  ==================================  ==============================
PA characterization    13 m + p, m = 0 to 3, p = 0 to 12   4 for p = 0, 3 for p = 1 to 12
Predistorter learning  13 q + k, q = 0 to 3, k = 0 to 12   2 for k = 0, 1 for k = 1 to 12
=====================  ==================================  ==============================

With these steps, on the Wiener-Hammerstein PA at order 13 and memory 3,
with both CFR stages and the hard clip on and the observation at R = 4
(368.64 Msps), adaptation from a cold start must reach an NMSE against G u
of -40 dB or better after 2^19 learning updates, within 1.5 dB of the float
twin with the same decimation, and improve the adjacent-channel power by
15 dB or more. Updates are counted as at R = 1, one for every tuple that
the learning engine takes, so a learning pass counts B updates at every R.
The target is measured by ``make test``.

Interpolation error
-------------------

At R > 1 the learning engine recomputes y_w from the moved u, while y_c is
moved by its own interpolator. At the start of a block y_w therefore
differs from the moved y_c by the error of the interpolators on the
actuator's nonlinear function, and the PA-model difference term of e(n)
is not zero there as it is at R = 1. The error stays small while the
spectral regrowth of the carrier lies inside the band of the interpolator
(below 0.2 of the sample rate).

The table below gives the figures for the 100 MHz carrier at -12 dBFS RMS
at R = 4, on the Wiener-Hammerstein PA at order 13 and memory 3 with a
converged set. Each is an error power over the power of the exact signal,
for the worst of the fractions 0 and 4/64 to 60/64. They were measured with
the float twin, which applies the interpolator taps of the Alignment
section to float data (Tamarisk-DPD verification, "Decimated
observation"). No make target runs this measurement. The block also
rounds the moved samples to 16 bits, which adds an error of about -86 dB
at this drive.

=======================================================  ========
Figure                                                   Worst
=======================================================  ========
Interpolator error on u                                  -85.9 dB
Interpolator error on y_c                                -85.8 dB
PA-model difference term at the start of a block,        -103.4 dB
over the power of u
=======================================================  ========

The difference term lies more than 60 dB below the NMSE target, so the
interpolation does not limit the loop at this carrier.
