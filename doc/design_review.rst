======================
Design review findings
======================

.. sectnum::

Findings
========

The architecture was reviewed before design work by readers who had only the
requirements and the architecture. Each row below gives the failing case that
was shown, its severity, the change made, and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 34 14

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A rollback swapped banks blindly, so a second fault put the rejected set back on air, and a half-written shadow could be rolled onto the air.
     - high
     - The bank unit keeps the last good bank and its NMSE. Rollback makes that bank active and is a no-op when it already is. The shadow is write-protected while it is the last good bank.
     - ``unit_coef``, ``unit_sup`` (divergence, second fault), ``bank_refusals``
   * - DR-2
     - An unusable verify capture froze adaptation with an unverified set on air, which overranged every retry.
     - high
     - An unusable capture while the active set is unverified first rolls back, then freezes.
     - ``unit_sup`` (unusable verify capture), ``loop_unusable``, ``learn_obs_faults``
   * - DR-3
     - After a PA step or a mode change every new set looked diverged against the old NMSE, so learning restarted forever.
     - high
     - The first usable capture after a rollback, a cold start or an apply is a baseline with no verdict. A limit on consecutive rollbacks stops learning with a status.
     - ``unit_sup`` (PA change, rollback limit), ``learn_mode_changes`` (baseline after every apply)
   * - DR-4
     - An apply between a commit and its verification judged the new set under another mode.
     - medium
     - The apply waits until no swap awaits verification, and the next usable capture is a baseline.
     - ``unit_sup`` (apply pending), ``static_apply_pending``
   * - DR-5
     - Saturation during write-back swapped in a shadow that mixed old and new slots.
     - medium
     - A saturating weight aborts the pass and the active bank stays. Only a failed verification rolls back.
     - ``unit_learn_saturate``, ``unit_sup`` (saturation during write-back)
   * - DR-6
     - The observation buffer ended before the aligned block, so the last samples of a 16K capture read stale data.
     - high
     - The observation is written from the coarse delay minus 260, and the aligned block uses only indices whose lags and Farrow taps lie in data of this capture.
     - ``align_stale_1k``, ``align_stale_16k``
   * - DR-7
     - A true delay of 256 peaked at the end of the range and always failed alignment.
     - medium
     - Correlate at -257 to +257 and accept peaks within plus or minus 256.
     - ``align_lag_edges``, ``align_lag_257``, ``unit_align``
   * - DR-8
     - A full-scale tone aligned at a random lag.
     - medium
     - A peak-uniqueness ratio and a minimum parabola curvature fail the alignment.
     - ``align_tone``, ``unit_align``, ``learn_zero_tone``
   * - DR-9
     - Per-order table scales weighted the two halves of the learning update differently.
     - high
     - Every product with a coefficient of order k carries that coefficient's own exponent s_k in the actuator and in both engines, so the A sum pairs h_kr at its own weight with v_(k-2).
     - ``unit_learn_*`` (bit-exact), ``learn_float``
   * - DR-10
     - The k = 1 term needed the reciprocal of the magnitude of y, unbounded near zero.
     - medium
     - The k = 1 term uses the unit phasor of y, taken as zero at y = 0.
     - ``unit_learn_*`` (bit-exact phasor path)
   * - DR-11
     - One shared pulse table could not serve eight generators.
     - high
     - Each generator has its own 64-word copy behind the RAM wrapper with a carry register for the lane offset.
     - ``unit_cfr_close``, ``unit_cfr_overload``, ``unit_cfr`` and ``unit_cfr_random`` (bit-exact against the reference model), and at the top level ``cfr_table_access``, ``cfr_drain``, ``cfr_generators``, ``cfr_papr_100m`` and ``cfr_papr_400m`` (tables written and read over APB, all eight generators playing them, output equal to the model)
   * - DR-12
     - Pulse tables and FFT arrays exceed 4,096 bits.
     - low
     - They are wrapper RAMs mapped to macros.
     - make lint, macro build (capture buffers, pulse tables and FFT arrays), ``unit_cap_macros``, ``unit_cfr_macros``, ``unit_stat_macros`` (FFT arrays)
   * - DR-13
     - The learning engine missed its cycle budget per sample.
     - low
     - Budget of 48 cycles per sample at full size and 24 at order 13, memory 3, with own multipliers for the beta, basis and phasor products.
     - ``unit_learn_full``, ``unit_learn_order13`` (budget asserted)
   * - DR-14
     - The convergence targets needed more simulated cycles than a CI run allows.
     - medium
     - One closed-loop run of about 15 million cycles measures both NMSE and adjacent-channel power.
     - ``loop_learn_wh``
   * - DR-15
     - Disabling a CFR stage cut pulses in flight.
     - low
     - An apply stops new allocations and waits until the generators are idle.
     - ``unit_cfr_drain`` (eight pulses in flight, drain of at most 32 cycles), checker ``a_drain_bounded``, and at the top level ``cfr_drain``, ``cfr_generators`` and ``cfr_apply_capture`` (no truncated pulse, apply at most 32 edges after the drain request)

Second reading
==============

A second reading of the architecture and the requirements found the cases
below. The table gives the case, the rule that the specification now states,
and what covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 34 14

   * - ID
     - Failing case
     - Severity
     - Rule
     - Covered by
   * - SR-1
     - In steady learning every idle point has an unverified swap, so an apply never takes effect.
     - high
     - With an apply pending, the supervisor verifies or rolls back the active set, skips the engine pass and commit, and goes idle. Stop resolves an unverified set by rollback.
     - ``unit_sup`` (apply pending in steady learning), ``learn_mode_changes``
   * - SR-2
     - CFR stopped allocating peaks for the whole time an apply was pending, which can be milliseconds.
     - medium
     - Peak allocation stops only once the supervisor is at the safe point, and the supervisor holds idle while the generators drain.
     - ``static_apply_pending``, ``cfr_apply_capture``, ``cfr_drain``
   * - SR-3
     - An order or memory change transmitted a truncated or stale coefficient set.
     - high
     - An apply that changes the structure loads the identity into the shadow and swaps it in so that it reaches the actuator with the new structure.
     - ``mode_change_traffic``, ``static_apply_pending``, ``learn_mode_changes``
   * - SR-4
     - Slow divergence was accepted step by step and overwrote the good set.
     - high
     - A new set is accepted only when its NMSE is within the margin of a level that follows the accepted sets and within twice the margin of the best accepted NMSE. After a rollback the baseline raises the references only when the restored set itself measures beyond the margin.
     - ``unit_sup`` (slow divergence, verdict level)
   * - SR-5
     - A wrong programmed observation phase made learning fade the transmitter.
     - high
     - The alignment unit measures the residual phase at the first alignment and after an unusable one, and applies its conjugate on chip.
     - ``align_hold``, ``align_hold_path``, ``unit_align``
   * - SR-6
     - The parabola misses the fractional delay by 2/64 on wideband signals.
     - medium
     - After the parabola the delay is refined by balancing correlations at equal Farrow offsets either side.
     - ``unit_align_refine``, ``unit_align_balance``, ``unit_align``

Envelope-tracking supply output
===============================

The architecture's section on the envelope-tracking supply output was
reviewed before its design by a reader who had the requirements and the
whole architecture. Each row below gives the failing case, its severity, the
change made and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 34 14

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - ET-1
     - Taken from the actuator input, the envelope path needed 25 samples of look-ahead (7 cycles) and about 23 stages, but only 15 of the transmit latency's cycles were left.
     - high
     - The path takes the hard-clip input five cycles earlier and forms the magnitude as min(\|v\|, T). The fraction of the delay uses a 4-tap filter whose weights are looked up at the apply. The path is 20 stages long and the transmit latency stays at 94 cycles.
     - ``env_lead16``, ``env_lag48``, ``unit_env_sweep``, the latency read of every case, ``make pnr-tdpd_env``
   * - ET-2
     - With a bank switch pending, the shaping table that drives the supply, or the one about to drive it, could be written and applied half-written.
     - medium
     - A bank is writable only while it is neither the applied bank nor the shadow-selected bank, nor the bank an apply replaced in the last 20 edges. A write in the apply cycle is judged on the values before that edge.
     - ``env_refusals``, ``unit_env_window``, checker ``tdpd_env_chk``
   * - ET-3
     - A 16-bit magnitude and several roundings gave errors of about 4 codes, beyond a 2-code target.
     - medium
     - The magnitude has 18 fraction bits from a table square root, every stage keeps guard bits and there is one rounding at the output. The target is 3 codes against the float path.
     - ``env_accuracy``, ``model_selftest``
   * - ET-4
     - With the supply following the envelope, the PA model fitted along the tracking curve is steeper than the slope that a weight change meets, so each block under-corrects, and a saturated ceiling lets the weights grow.
     - medium
     - The update keeps its direction and fixed point. The closed-loop case raises the learning steps, and the plant's table keeps the PA short of hard saturation at the clip level. The engines are unchanged.
     - ``loop_learn_et``
   * - ET-5
     - A reset in traffic with the supply lagging left RF samples in the DAC transport without codes, and the supply stream's tvalid low through reset and refill.
     - low
     - tvalid is low only in reset and high from the first cycle after. Codes are 0xFFFF in reset and for the 48 beats in which the path fills. The specification states what the modulator does while tvalid is low.
     - ``env_reset_traffic``, ``unit_env_reset``, ``unit_reset_x``, ``make gate-reset``

Sub-Nyquist observation
=======================

The architecture's section on sub-Nyquist observation was reviewed before
its design by a reader who had the requirements and the whole architecture.
Each row below gives the failing case, its severity, the change made and the
test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 34 14

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SN-1
     - In learn mode every gap between capture cycles has a committed set awaiting verification, so an apply of the decimation, or of order and memory, would wait as long as learning succeeds.
     - high
     - None needed in the block. With an apply pending, the running cycle verifies or rolls back the active set and makes no commit, so the safe point comes within one capture cycle. The specification states how the decimation apply meets it.
     - ``obs_apply_learn`` (R changed by an apply while learning, baseline after it, holds released), ``unit_sup`` (apply pending in steady learning)
   * - SN-2
     - The CFR stages stopped allocating peaks from the apply request on, so peaks went to the hard clip for a whole capture cycle rather than 32 cycles.
     - high
     - None needed in the block. The drain request rises only at the safe point, and the apply waits at most 32 cycles for it.
     - ``obs_apply_drain`` (no peak dropped while a decimation apply waits in a learning pass, fewer than 64 per stage once it is taken), ``cfr_apply_capture``, ``static_apply_pending``
   * - SN-3
     - At R > 1 a beat was due only from the first beat on, so a dead observation link never aborted the capture, never froze or rolled back an unverified set, and left a pending apply waiting for ever. A late first beat also moved the block past u.
     - high
     - The first beat must arrive in the R cycles that end at the edge that the coarse loop delay gives, or the capture aborts with ``CAP_OBS_MISS``. After it a beat is due every R cycles, and a missing or extra beat aborts. The observation starts at least 260 samples ahead of u(0).
     - ``obs_first_beat_window`` (first beat at each edge of the window and one edge either side, R = 2, 4 and 8), ``obs_beat_miss`` (missing and early beats at R = 4), ``obs_dead_link`` (tvalid low at R = 4, abort, rollback of an unverified set)
   * - SN-4
     - At R = 4 a block carries a quarter of the errors, so 2^19 processed samples hold 2^17 errors, and the target assumed learning as fast as at R = 1 with the same steps.
     - medium
     - At R > 1 the step exponents are lowered by up to log2 R. The vectors for R = 4 were chosen in the float twin, which showed the delayed update stable at them, and the specification states them with the R = 4 target.
     - Float twin at R = 4 (seeds 16, 1, 2 and 3), ``twin_check`` (decimated loop), ``loop_learn_subnyq`` (closed loop at R = 4, which meets the adjacent-channel target but reaches -37.62 dB against G u, 20.87 dB from the twin, a listed known issue)
   * - SN-5
     - A dead or silent observation failed the alignment before the evaluate pass measured its power, so the low-power freeze reason never appeared and firmware could not tell a dead receiver from a wrong delay, at every R.
     - low
     - The capture sums the energy of the observation samples it writes, and the supervisor compares it per written sample with the power floor before it starts the alignment, at every R.
     - ``obs_low_power`` (dead ADC and silent observation at R = 1 and R = 4 freeze with ``FREEZE_LOW_POWER``, no alignment started), ``capture_obs_energy`` (energy sum against the model at R = 1 and R = 4)
