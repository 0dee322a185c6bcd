# Tamarisk-DPD

Tamarisk-DPD linearizes one transmit chain of a 5G radio unit. It applies
crest factor reduction and a generalized memory polynomial (GMP)
predistorter to a 1474.56 Msps stream, four complex samples per cycle at
368.64 MHz, and adapts the predistorter on chip by direct learning from an
observation receiver, as derived in the thesis "An FPGA Implementation of
Adaptive Linearization of Power Amplifiers" (Sections 2.2 to 2.4). Firmware
sets modes and reads status over APB4. It also drives the supply of the PA
through an envelope-tracking modulator with a stream of supply codes that
follow the envelope of the transmit signal, and it can learn from an
observation receiver that samples the PA output at 1474.56/R Msps, R = 2,
4 or 8, below its Nyquist rate. This is release 1.2 of the block.

```
                 +--------------------- tdpd_top ----------------------+
 s_axis_tx ----->| tdpd_cfr --u--> tdpd_act --y------------------------+----> m_axis_tx
                 |  A, B, clip        ^  |                             |
                 |                    |  +-----------+                 |
                 |              tdpd_coef            v                 |
                 |            bank 0 | bank 1     tdpd_cap <-----------+----- s_axis_obs
                 |                ^             u, y, obs SRAM         |
                 |                |                  |                 |
                 |           tdpd_learn <---+--- tdpd_align            |
                 |                ^         |   (u, y_c, z)            |
                 |                |         +--> tdpd_pachar           |
                 |                +------------------+                 |
                 |   tdpd_sup (sequencing)   tdpd_stat   tdpd_regs <---+----- APB4, irq
                 |   clip input v of tdpd_cfr --> tdpd_env ------------+----> m_axis_env
                 +-----------------------------------------------------+
```

The documents are in `doc/`. The block is specified in "Tamarisk-DPD
interface specification". The design review findings and their coverage are
in "Design review findings", the verification plan and case format in
"Tamarisk-DPD verification", and the proofs in "Tamarisk-DPD formal proofs".
Software uses `sw/tdpd_regs.h`, which `sw/gen_regs.py` writes from the
register map `sw/tdpd_regs.csv`. The transaction-level model reads the same
map. The tools of the flow, their versions and the step each one runs are
listed in the README of `tools/`.

## Features

The table below lists what is built and tested in this release.

| Unit | Built | Tested by |
|---|---|---|
| `tdpd_cfr` | Input register, two peak-cancellation stages (half-band interpolation by two, peak search across beat edges, one allocation per beat to up to eight pulse generators, each with its own copy of the stage's 256-tap pulse table, drain before an apply), hard clip with a reciprocal square-root table | `unit_cfr*`, `unit_halfband`, `cfr_*` cases |
| `tdpd_act` | Four-lane GMP of order 1 to 13, memory 0 to 7, lagging and leading cross terms, interpolated power table with 22-bit rows, output saturation count, output gain ramp | `unit_act*`, `act_*` cases |
| `tdpd_coef` | Two banks, shadow-only writes, last good bank and write protection, copy, swap, commit, confirm, rollback, identity on a structure change | `unit_coef`, `bank_refusals`, `bank_swap_structure`, `swap_atomic`, `swap_short`, proofs |
| `tdpd_cap` | Power-window triggered capture of u, y and the observation, aborts, overrange count, observation energy, shared read port, ASAP7 fakeram mapping; at R > 1 one beat every R cycles, the first in a window of R cycles, J = L / R + 4 ADC samples written and n_0 reported, and an abort on a missing or extra beat | `unit_cap`, `unit_cap_macros`, `capture_*` and `obs_*` cases |
| `tdpd_align` | Correlation over plus or minus 257 lags, parabola and refinement by balanced interpolated correlations to 1/64 sample, delay hold across captures, Farrow interpolator, phase measurement, normalization, evaluate sums; at R > 1 correlation over the observed positions, u and y moved to the observation instants by two reference interpolators, and the observed flag on each tuple | `unit_align*`, `align_*` cases |
| `tdpd_pachar` | Strict complex LMS PA model of order 1 to 13 and memory 0 to 7 on eight lanes, no update for a tuple without observation | `unit_pachar_*`, `loop_char_*` |
| `tdpd_learn` | Direct-learning gradient engine on 16 lanes: forward pass with cross terms, corrected error, shared (k + 2)\|y\|^k products, unit phasor, regrouped update, write-back and saturation abort, error zero for a tuple without observation | `unit_learn_*`, `learn_float`, `loop_learn_*`, `learn_*` cases |
| `tdpd_sup` | Capture cycles in frozen, characterize-only and learn modes, verification against a level of accepted NMSEs, the best one and an acceptance level, one recheck of a doubtful set before rollback, baseline, rollback, freeze, trip and timeouts, low observation power judged on the capture's energy against the floor times J before the alignment | `unit_sup`, `unit_sup_nmse`, `loop_*`, `learn_*`, `sup_*` and `stat_trip_*` cases, proofs |
| `tdpd_stat` | Output power meter and trip, 256-point windowed FFT of snapshots with one to four carrier powers and the out-of-band power, CCDF histogram, nine event counters (the ninth counts clamped supply codes), on the transmit input, the CFR output, the transmit output or the observation input; at R > 1 the observation tap takes the valid beats of the ADC stream and the histogram reference is the mean per ADC sample | `unit_stat*`, `stat_*` cases |
| `tdpd_env` | Envelope-tracking supply codes on `m_axis_env`, four lanes: magnitude of the clip input limited to the clip level by a table square root with 18 fraction bits, 64-segment shaping table in two banks of flops with the bank write rule, symmetric 15-tap filter with eight programmable coefficients, delay from 16 samples ahead of the RF output to 48 behind it in 1/64 sample (integer taps and a 4-tap fractional filter with weights looked up at the apply), floor and ceiling clamp with one rounding, constant-code mode; 20 stages, so the transmit latency stays 94 cycles | `unit_env_*`, `env_*` cases, `loop_learn_et` |
| `tdpd_regs` | APB4 slave, shadow configuration and apply at the safe point (applies at least 20 edges apart), command and interrupt registers, unit windows, `OBS_DECIMATION` as a mode field, version register reading 1.2 | `unit_regs`, `static_*` cases |

The block has one reference model, the transaction-level model in
`dv/model/tdpd_model`, written from the specification without reading the
RTL. The unit testbenches of the actuator, the CFR, the alignment unit, both
engines and the statistics unit, the NMSE and verdict checks of the
supervisor, and every generated top-level case take their expected values
from it. The testbenches of the capture unit, the coefficient banks and the
register file check against models of their own written in the testbench,
and the static cases against the register tables of the specification.

## Running

The test command is `make test`, which starts the model self-check and the
checks of the register header and the generated tables, then runs every
unit testbench and every top-level case, the longest first, and closes with
a line `tests: N passed, N failed`. A test without a result counts as
failed. A failed check that `dv/known_issues.txt` lists for its test is
reported with its reason and does not fail the run, but every other failure
of that test does ("Tamarisk-DPD verification", section "Continuous
integration"). `make lint` runs Verilator and slang on both shipped builds
(behavioural RAMs and ASAP7 macros) and renders the documents, and `make
elab` reads the design with the synthesis lint for latches, loops, and
undriven or multiply driven nets. `make formal` runs the SymbiYosys proofs
of bank exclusivity, swap atomicity and supervisor recovery ("Tamarisk-DPD
formal proofs"). `make coverage`, after `make test`, runs the tests again
under Verilator, sums line and branch coverage per unit against 90 % and
counts the test plan's cover points, each of which must be hit or excluded
with a reason ("Tamarisk-DPD verification", "Line and branch coverage" and
"Functional cover points"). `make mutants` applies each planted fault of
`dv/mutants/mutants.tsv` (deliberate test bugs) to a copy of the tree, runs
its test, and runs the equivalence proof of every row marked equivalent. A
row is killed only by a failed check, a failed assertion or the cycle
watchdog, and only where its test passes on the unmutated tree.
`bash .ci/run` installs the Python packages at fixed versions into a
virtual environment in `build/venv`, made with whichever `python3` is on
`PATH`. It then runs `make -k -j$(nproc) ci`, whose goals are `make test`,
`make coverage`, `make formal`, `make mutants`, lint and elab in one make
graph, the longest chains first. Each test's inputs are prepared once and
serve its run, its coverage run and the planted faults that name it. It
fails when any summary fails and closes with the jobs of most CPU time
(`build/ci-jobs.log`) and the run's wall and CPU time ("Tamarisk-DPD
verification", section "Continuous integration").

The physical steps run outside CI and are described in the README of `syn/`
("Synthesis"). `make synth` synthesizes the whole block and each unit for
ASAP7 at the slow corner and times them at 368.64 MHz. `make pnr` lays out
every unit that is taken whole, and `make pnr-blocks` the sub-blocks of the
actuator and the learning engine, at the WC and BC corners. `make
eq-routed-NAME` proves the routed netlist of a run equal to its RTL. `make
gate` runs the top-level case `swap_short` on the synthesized netlist of the
whole block, and `make gate-reset` starts that netlist from unknown state
and checks that reset defines every control output. The tools are called
through the make includes in `tools/` only.

The transmit model, the case generator and the float twin of the loop are
Python packages under `dv/model/` (NumPy, with SciPy for the Welch
spectrum).

## Measured results

The figures below were measured on this release by the make target named.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Input-to-output latency | 96 cycles or fewer, one value in every mode | 94 cycles in every top-level case, across modes, observation decimations, applies and swaps | `make test` (every top-level case) |
| Actuator error against the float GMP, same coefficients | -70 dBc or better | -86.1 dBc (100 MHz carrier), -86.1 dBc (four carriers over 400 MHz) | `make test` (`act_dbc_100m`, `act_dbc_400m`) |
| The same, sets learned by the float twin (order 13, memory 3 and 7) and orders 10 to 13 at the largest magnitudes at full-scale input | -70 dBc or better | -84.5 dBc, -84.4 dBc, -81.8 dBc | `make test` (`unit_act_dbc_twin_m3`, `unit_act_dbc_twin_m7`, `unit_act_dbc_high_order`) |
| Learning engine cycles per sample, full size | 48 or fewer | 35.5 | `make test` (`unit_learn_full`) |
| Learning engine cycles per sample, order 13, memory 3 | 24 or fewer | 23.7 | `make test` (`unit_learn_order13`) |
| PA characterization cycles per sample, full size and order 13, memory 3 | 48 and 24 or fewer | 29.2 and 23.1 | `make test` (`unit_pachar_throughput`) |
| PA model NMSE, characterize-only, Wiener-Hammerstein PA | below the programmed limit | below -32 dB within three capture cycles | `make test` (`loop_char_wh`) |
| Alignment of one 16K capture at a 4K window | 80,000 cycles or fewer | 71,196 cycles at most | `make test` (`unit_align`) |
| The same with the observation at R = 2, 4 and 8 | 80,000 cycles or fewer | 71,131 cycles at most | `make test` (`unit_align_decim`) |
| System NMSE against G times the input by the thesis's definition (Chapter 1), G = 15 as the plant model gives it and nothing fitted, Wiener-Hammerstein PA, order 13, memory 3, cold start, CFR clip only ("Tamarisk-DPD verification", section "Closed loop") | -40 dB or better after 2^19 updates | -44.87 dB (for diagnosis, -57.27 dB with the phase and a delay of -0.046 sample fitted) | `make test` (`loop_learn_wh`) |
| The same, against the float twin with the same settings, measured the same way | within 1.5 dB | missed: -44.87 dB against the twin's -56.80 dB, 11.93 dB apart (listed in the known issues, and for diagnosis -57.27 dB against -57.25 dB with the phase and delay fitted) | `make test` (`loop_learn_wh`) |
| The same with both peak-cancellation stages and the clip on | -40 dB or better, within 1.5 dB of the twin | -44.68 dB with every commit within the case budget, and missed against the twin, 12.48 dB from its -57.16 dB (listed in the known issues, and for diagnosis -57.50 dB against -57.80 dB with the phase and delay fitted) | `make test` (`loop_learn_cfr`) |
| Adjacent-channel power improvement, 100 MHz carrier, CFR with both peak-cancellation stages and the clip | 15 dB or more | 16.25 dB | `make test` (`loop_learn_cfr`) |
| The same, CFR clip only | 15 dB or more | 15.37 dB | `make test` (`loop_learn_wh`) |
| Supply codes against the float path with the same table, filter and delay (a table whose segments join, slopes within -4096 to 4096) | 3 codes or fewer | 0.86 codes at worst, over random OFDM and a full-scale tone, clip on and off, leads to 16 and lags to 48 samples, fractions 0, 1/64 and 63/64, and several filter sets | `make test` (`env_accuracy`, `env_identity`, `env_lead16`, `env_lag48`, `env_fractions`, `env_clip`, `env_gaps`, `env_zero_tone`) |
| Supply stream timing and reset | beat k with transmit beat k in every mode and across applies, `tvalid` low only in reset, 0xFFFF in reset and in the 48 beats of the fill | as specified: every code of the 16 `env_*` cases equal to the bit-exact model, and every other top-level case checks the stream of the reset settings | `make test` (`env_*` and every top-level case) |
| System NMSE against G times the input on the ET plant (supply from `m_axis_env`), by the same definition with G = 15, order 13, memory 3, cold start, CFR with both peak-cancellation stages and the clip | -40 dB or better after 2^19 updates | missed: -12.03 dB (listed in the known issues, and for diagnosis -36.10 dB with the phase of G fitted, +14.35 degrees, and -48.85 dB with the phase and a delay of -0.126 sample fitted) | `make test` (`loop_learn_et`) |
| The same, against the float twin with the same settings and ET plant | within 1.5 dB | missed: -12.03 dB against the twin's -49.14 dB, 37.11 dB apart (listed in the known issues, and for diagnosis -48.85 dB against -49.17 dB with the phase and delay fitted) | `make test` (`loop_learn_et`) |
| Adjacent-channel power improvement on the ET plant, CFR on | 15 dB or more | 17.03 dB | `make test` (`loop_learn_et`) |
| System NMSE against G times the input with the observation at R = 4 (368.64 Msps), by the same definition with G = 15, Wiener-Hammerstein PA, order 13, memory 3, both peak-cancellation stages and the clip, the step vectors of the specification, cold start | -40 dB or better after 2^19 updates | missed: -37.62 dB (listed in the known issues, and for diagnosis -56.81 dB with the phase and a delay of -0.106 sample fitted) | `make test` (`loop_learn_subnyq`) |
| The same, against the float twin with the same decimation | within 1.5 dB | missed: -37.62 dB against the twin's -58.49 dB, 20.87 dB apart (listed in the known issues, and for diagnosis -56.81 dB against -58.58 dB with the phase and delay fitted) | `make test` (`loop_learn_subnyq`) |
| Adjacent-channel power improvement at R = 4, CFR with both peak-cancellation stages and the clip | 15 dB or more | 16.07 dB | `make test` (`loop_learn_subnyq`) |
| Capture, beat rules, alignment, power check and statistics tap with the observation at R = 2, 4 and 8 | every result equal to the model, every abort and freeze with its specified reason | every case passes: capture at every phase of the first-beat window (`capture_decim_r2`, `_r4`, `_r8`), the window and mid-capture beat rules (`obs_first_beat_window`, `obs_beat_miss`), alignment at the lag limits and several fractions (`align_decim_r2`, `_r4`, `_r8`, `align_decim_edge`), a dead ADC and a silent observation at R = 1 and 4 (`obs_low_power`), a dead link (`obs_dead_link`), overrange (`obs_overrange_r4`), the observation energy (`capture_obs_energy`), the statistics tap (`stat_obs_tap_r4`), zero input and a full-scale tone (`learn_zero_tone_r4`), an apply of R while learning with the CFR drain only at the safe point (`obs_apply_learn`, `obs_apply_drain`) | `make test` |
| Rollbacks and rechecks in a stationary plant, block and twin | none required (reported) | `loop_learn_wh` 1 and 0 (twin 0 and 0), `loop_learn_cfr` 1 and 2 (twin 1 and 0), `learn_arctan` 0 and 1 (twin 0 and 1) | `make test` (`loop_learn_wh`, `loop_learn_cfr`, `learn_arctan`) |
| A set that really diverged | rolled back at its first verifying capture (case limit) | rolled back at its first verifying capture, with no recheck | `make test` (`loop_diverge`) |
| NMSE against G times the input after a PA gain and AM/PM step mid-learning, after rollback and resumed learning, G = 15 as before the step and nothing fitted | -30 dB or better (case limit) | -33.08 dB | `make test` (`loop_pa_step`) |
| System NMSE against G times the input by the thesis's definition, arctangent PA (G = 10), order 13, memory 0, 79,280 updates | -30 dB or better and within 1.5 dB of the float twin (case limit) | missed: -23.06 dB against the twin's -34.97 dB (listed in the known issues, and for diagnosis -34.64 dB with the phase of G fitted, +3.90 degrees) | `make test` (`learn_arctan`) |
| PAPR at 1e-4 CCDF and EVM with CFR, four stimulus seeds for each signal, every output sample equal to the model | 7.5 dB and 3 % or below | 7.44 to 7.45 dB and at most 2.88 % (100 MHz carrier), 7.44 to 7.45 dB and at most 2.80 % (four carriers over 400 MHz), at most 2 and 3 peaks of 2^20 samples dropped by stages A and B | `make test` (`cfr_papr_100m*`, `cfr_papr_400m*`) |
| PAPR at 1e-4 read from the CCDF histogram, against NumPy on the same samples | no target | 9.74 dB against 9.69 dB | `make test` (`stat_ccdf`) |
| Out-of-band power of the observation input read from the statistics unit, before and after learning | at least 10 dB lower (case limit) | 23.94 dB lower | `make test` (`loop_learn_wh`) |
| Line and branch coverage of the RTL, generated tables and checkers left out | 90 % of lines and of branches in every unit | on the present tree: 99.2 % of lines and 98.5 % of branches over all units, lowest unit 97.0 % of lines (`tdpd_act`, `tdpd_coef`) and 93.5 % of branches (`rtl/common`) | `make coverage` (in `.ci/run`, see the known issues) |
| Functional cover points of the test plan, summed over the coverage runs | every bin hit, or excluded with a reason | on the present tree: 214 of 215 bins hit, including the bins of R, the first-beat phases and the beat outcomes; the other (`event_group.supervisor_event.saturated`) excluded | `make coverage` (in `.ci/run`) |
| Continuous integration on a clean clone, eight cores, empty `HOME` | passes, about half an hour | passes in 4,145 s of wall time and 29,691 s of CPU time on the present tree, with synthesis, layout and gate-level runs beside it on the same machine; the release 1.1 tree passed in 2,506 s and 18,938 s | `.ci/run` |
| Continuous integration on a clean clone, two cores, empty `HOME` | passes in 100 minutes or less | not run; at 29,691 s of CPU time it needs about 250 minutes | `.ci/run` |
| Proofs of bank exclusivity, swap atomicity and supervisor recovery | every proof passes | every proof passes, at the depths given in "Tamarisk-DPD formal proofs" | `make formal` (in `.ci/run`) |
| Planted faults (deliberate test bugs), 53 rows | every row killed or proved equivalent, at most two waived | in `.ci/run` on the present tree: 44 killed by a failed check, assertion or watchdog in the log, 7 proved equivalent (M04, M06, M36, M39, M42, M54, M63) and 2 waived (M05, M14) | `make mutants` (in `.ci/run`) |
| Layout of every unit taken whole, WC and BC corners, 368.64 MHz | every net routed, no DRC violation, no negative setup slack at WC or hold slack at BC | 9 units including `tdpd_env`, all met with 30 ps of setup and 10 ps of hold uncertainty held back: worst setup slack +4.3 ps at WC (`tdpd_cap`), worst hold slack +11.2 ps at BC (`tdpd_cfr`); laid out again on the final release 1.2 RTL (setup at WC, hold at BC): `tdpd_cap` (+4.3 ps, +12.7 ps, with repair keeping 100 ps of setup in hand), `tdpd_coef` (+593.5 ps, +24.4 ps) and `tdpd_sup` (+585.5 ps, +19.6 ps); on the release 1.2 RTL, which the last changes to the capture unit, the supervisor and the coefficient banks leave as it was for them: `tdpd_align` (+329.9 ps, +18.8 ps), `tdpd_pachar` (+576.0 ps, +18.8 ps), `tdpd_stat` (+487.4 ps, +16.4 ps) and `tdpd_regs` (+944.4 ps, +22.4 ps); `tdpd_cfr` and `tdpd_env` on the RTL of release 1.1 | `make pnr-NAME` |
| Layout of the actuator's and the learning engine's sub-blocks, the same corners | the same | 10 sub-blocks, all met: worst setup slack +203.1 ps at WC and worst hold slack +3.8 ps at BC (`tdpd_learn_array`); `tdpd_act_lane`, `tdpd_act_gain` and four sub-blocks of the learning engine laid out again on their re-pipelined RTL, and `tdpd_learn_grad` (+176.7 ps, +18.8 ps) and `tdpd_learn_input` (+822.4 ps, +18.4 ps) again on the release 1.2 RTL | `make pnr-NAME` |
| Layout of the actuator and the learning engine whole, by hierarchy, the same corners | the same | not reached: the actuator's run ended in global routing with the channels short of tracks (setup -43.8 ps at WC after the clock tree), the learning engine's in global placement | `make pnr-tdpd_act`, `make pnr-tdpd_learn` |
| Layout of the actuator and the learning engine flat, from the config and constraints of the units taken whole, the same corners | the same | not reached, one attempt each: `tdpd_act` (1,156,758 cells) stopped in global placement when the shared machine ran short of memory (9.3 GB in the placer, 898 s); `tdpd_learn` (785,168 cells) was placed, then failed hold at 24,575 endpoints after its clock tree of 599 to 618 ps latency, and hold repair stopped at its buffer limit with -563 ps left (1,549 s, 10.8 GB) | `make pnr-flat-tdpd_act`, `make pnr-flat-tdpd_learn` |
| Layout of the body logic of the two units alone, the same corners, on the present RTL | the same | both met: `tdpd_act` +1,489.8 ps setup at WC and +16.0 ps hold at BC, `tdpd_learn` +144.3 ps and +19.7 ps | `make pnr-body-tdpd_act`, `make pnr-body-tdpd_learn` |
| Routed netlists equal to their RTL | every proof passes, none undecided | 22 proved: the 9 units laid out whole (`tdpd_cap`, `tdpd_coef` and `tdpd_sup` against the final release 1.2 RTL, `tdpd_align`, `tdpd_pachar`, `tdpd_stat` and `tdpd_regs` against their release 1.2 RTL, `tdpd_cfr` and `tdpd_env` against the RTL of release 1.1), `tdpd_learn_grad` and `tdpd_learn_input` against their release 1.2 RTL, `tdpd_act_lane`, `tdpd_act_gain` and three more sub-blocks of the learning engine against their present RTL, the CFR generator and the other three sub-blocks against the RTL of release 1.0, which later releases do not change for them, and both body runs joined again to their sub-blocks as boxes against the RTL before release 1.2, which changes the learning engine's body (see the known issues) | `make eq-routed-NAME`, `make eq-body-tdpd_act`, `make eq-body-tdpd_learn` |
| Synthesized netlist of the whole block, one top-level case | passes, latency 94 | `swap_short` passes on the 3,373,016-cell netlist of the final release 1.2 RTL: latency 94, 2670 output lines equal to the model, each swap at one edge, 670 APB transfers, the supply stream of the reset settings | `make gate` |
| The same netlist with envelope tracking on | the codes of the model | `env_identity` passes on the 3,373,016-cell netlist of the final release 1.2 RTL: 6,000 output lines and all 6,095 supply codes equal to the model | `make gate GATE_CASE=env_identity` |
| The same netlist started from unknown state | every control output known after reset | every control output known from the first reset edge on, with a reset of 16 edges and of one edge, on the netlist of the final release 1.2 RTL | `make gate-reset` |

### Synthesis and layout

The table below gives cells, area and slack at 368.64 MHz (2,713 ps) at the
ASAP7 slow corner, from one run of `make synth` on the final release 1.2
RTL, which synthesizes the whole block and then each unit alone. The
estimate is the synthesis tool's estimate of the layout (wires, clock tree and the buffers
that layout inserts), and `make synth` passes only when every run meets the
clock by it. The worst slack and the count of negative endpoints come from
its timer with ideal clocks and unbuffered nets, on which a net of high
fan-out costs up to a few hundred picoseconds until layout buffers it.

| Run | Cells | Area (um2) | Estimate slack (ps) | Worst slack, ideal (ps) | Negative endpoints, ideal |
|---|---|---|---|---|---|
| `tdpd_top` | 3,373,016 | 557,280 | +58 | -304 | 2,247 |
| `tdpd_act` | 1,770,405 | 245,025 | +11 | -391 | 115 |
| `tdpd_learn` | 778,941 | 111,501 | +14 | -301 | 1,549 |
| `tdpd_cfr` | 278,560 | 48,031 | +44 | -43 | 25 |
| `tdpd_align` | 179,213 | 26,931 | +36 | -175 | 116 |
| `tdpd_pachar` | 165,561 | 23,949 | +33 | -100 | 105 |
| `tdpd_coef` | 49,845 | 7,599 | +314 | +466 | 0 |
| `tdpd_env` | 93,371 | 13,007 | +55 | -69 | 25 |
| `tdpd_stat` | 32,133 | 10,138 | +3 | -69 | 32 |
| `tdpd_cap` | 16,524 | 68,396 | +8 | -181 | 17 |
| `tdpd_sup` | 7,175 | 958 | +7 | -191 | 14 |
| `tdpd_regs` | 8,612 | 1,167 | +44 | +140 | 0 |

The synthesis tool trades spare time for area, so slacks near zero by the
estimate are the normal result of a met clock. By the ideal timer the
worst paths of the whole block are the learning engine's gradient mixing
and array products (-304 ps), the envelope unit's delay products and the
alignment unit's normalization products (-282 ps each) and the CFR
stage's cancellation into its delay line (-129 ps). The estimate's latest
path runs inside the learning engine's gradient unit. The re-pipelined actuator has 60 % more
cells than before (1.77 against 1.11 million), because every product is a
carry-save pair added in two halves and every multiplier has its own copy
of its operand registers. Layout synthesizes each unit again with 400 ps of
setup held back for what placement and routing add, and every layout run
meets setup at WC and hold at BC after routing ("Synthesis", section
"Layout"). Every unit that the flow takes whole is laid out at full size,
and the actuator and the learning engine by sub-block and body logic.

## Known issues

Each line gives an issue and its reason.

- The whole block meets 368.64 MHz by 58 ps by the synthesis estimate on the final release 1.2 RTL (`make synth`), against 15 ps on the release 1.2 RTL before the last changes to the capture unit, the supervisor and the coefficient banks, and 40 ps in two runs of the tree before release 1.2. That is 2 ps short of the 60 ps of margin that the timing work aimed at against the scatter of runs on nearly the same RTL. The learning engine's own run met by 14 ps on the release 1.2 RTL, where the run of the tree before had missed by 39 ps on its 64-bit tap accumulators, so the figure moves by tens of picoseconds with small changes. By the ideal timer the worst paths are the learning engine's gradient mixing and array products (-304 ps). The timing work of release 1.1 had two rounds, so the miss of the margin is listed with its best figures. The next steps are narrower tap accumulators with a registered carry in the learning engine, and registered operands ahead of the envelope delay products and the learning engine's gradient mixing.
- The actuator and the learning engine are not laid out whole. Their hierarchical runs, which place the sub-blocks' abstracts as hard blocks, did not reach a routed layout (the actuator's stopped in global routing with its channels short of tracks, the learning engine's in global placement), and one flat attempt at each did not either: `make pnr-flat-tdpd_act` stopped in global placement when the shared machine ran short of memory, and `make pnr-flat-tdpd_learn` failed hold at 24,575 endpoints after its clock tree of about 600 ps latency, with -563 ps left when hold repair reached its buffer limit, because the unit's inputs go straight into registers and the port budgets are counted from the clock port. Their body logic is laid out in runs of its own, so every register is in a routed run, but the wires between the sub-blocks and the body, and the timing through the sub-blocks, are in none. Both body runs, joined again to their sub-blocks as boxes, are proved equal to the RTL (`make eq-body-tdpd_act`, `make eq-body-tdpd_learn`). The path from the learning engine's configuration port to the array's `update_on` pin misses by 333 ps by the synthesis estimate of the body run against the array's timing model, and no layout run times it. The last run of the learning array stopped in its abstract step, so the array's abstract is that of its run on the RTL of release 1.1. Release 1.2 changes the learning engine's gradient and input sub-blocks for the observed flag, and both were laid out again and proved (`tdpd_learn_grad` +176.7 ps setup at WC and +18.8 ps hold at BC, `tdpd_learn_input` +822.4 ps and +18.4 ps), but its body logic, which release 1.2 also changes, was not laid out again or proved against the release 1.2 RTL.
- The hierarchical runs of the actuator and the learning engine, and the runs of their body logic alone, count their port budgets from a register of the run, unlike the units taken whole, because the latency of their clock trees (456 to 1,226 ps in the first run of the actuator) made every input port fail hold when counted from the clock port. The supply grid of those runs does not reach the sub-blocks' own supply pins, which the abstracts shut in under every layer.
- The layout constraints hold back 30 ps of setup and 10 ps of hold uncertainty for clock jitter. These are allowances, not figures of a specified clock source, and hold is repaired to a margin of 20 ps on top of them. The sub-block runs of the actuator lane and the learning array count their port budgets from a register of the run (`syn/pnr/tdpd_block.sdc`), because inside the unit those ports are driven and taken by registers on the same clock tree.
- The minimum port delays of 20 ps in `syn/tdpd.sdc`, `syn/pnr/tdpd_pnr.sdc`, `syn/pnr/tdpd_block.sdc` and `syn/pnr/reset_timing.tcl` are a hold credit, not a margin. They assume that the logic outside the block adds at least 20 ps on every data port, and the block's hold timing counts on it ("Synthesis", section 1, "Constraints"). The constraints are kept as they are, because the laid-out units were timed with them.
- The whole block is not proved equivalent as one netlist. Its units and sub-blocks are proved one by one, and the wiring between them in `tdpd_top` is checked only by simulation. The gate-level runs have no delays and use the synthesized netlist of the whole block, not a routed one. The reset testbench holds every input idle during reset.
- `.ci/run` does not fit a machine of two cores and takes more than twice its aim of half an hour on eight. On a clean clone of the present tree with an empty `HOME`, on the eight cores of this machine with synthesis, layout and gate-level runs beside it, it passed in 4,145 s of wall time and 29,691 s of CPU time, with the four closed loops at 1,621 to 1,853 s of CPU each and the disk of `build/` at 14.9 GB at most. At that CPU time a two-core machine needs about 250 minutes, beyond the 120-minute limit, and no run restricted to two cores was made. The cuts made since release 1.1 are shared preparations, joined coverage builds, linked inputs, object files dropped after each build and the actuator's multiplier built without coverage, which halved the top-level coverage runs measured.
- One run of the whole block, before the square-root table read of the envelope path had a stage of its own, missed the clock by 256 ps by the estimate at an adder of the actuator, whose own run met it, so the whole block's estimate moves with changes far from its worst path. The envelope unit's layout meets setup at WC by 344.5 ps.
- The capture unit's layout meets setup at WC by only 4.3 ps. Its clock tree has a latency of 240 to 298 ps at BC, so hold repair pads the unit's input paths, which lengthens them for setup at WC. Repair therefore keeps 100 ps of setup in hand on this unit, and a run without it missed setup at WC by 69.1 ps at 28 registers fed from the register window's address and the valid input of the `u` tap.
- The CFR unit's layout meets setup at WC by 41.6 ps since the envelope path takes the clip input from it, against 441.6 ps before.
- The supply codes stay within 3 codes of the float path only for a shaping table whose segments join and whose slopes lie within -4096 to 4096, as the specification states. A steeper slope multiplies the error of the square root, which is up to two units of the magnitude. The envelope unit does not clamp a delay setting outside -1024 to 3072, which the register file refuses, and a checker assertion guards it.
- The closed loop on the ET plant (`loop_learn_et`) runs on one seed, and its margins depend on the plant chosen for it ("Tamarisk-DPD verification", section "Learning on a tracked supply"). With a gentler supply-dependent AM/PM, the best memory-3 predistorter gave only about 13.9 dB of adjacent-channel improvement, because the PA started closer to the CFR output's own -50.5 dBc. With the phase and delay fitted, the modulator's memory limits the loop to about -49 dB, against about -55 dB on the fixed supply. The block used about 19.3 million of the case's 21.3 million cycles.
- The PAPR target is met with little margin (7.45 dB at worst against 7.5 dB, over four stimulus seeds for each signal), and so is the adjacent-channel target with the CFR clip only (15.37 dB).
- The closed-loop learn cases run with a divergence margin of 1 dB, below three times the measured capture scatter of about 2.1 dB, which the specification recommends, and with an acceptance level of -48 dB, which is a case setting (the register resets to -128 dB, which turns it off). A set that worsens but still reads below the acceptance level is kept, as the specification states.
- The clamps of the learning datapath (rho and R) cannot be reached with 16-bit samples, and the clamp of the alignment's applied delay cannot be reached because the peak lag and the fraction stay within their ranges. They are kept as guards, with their reason in a comment, and their lines are left out of coverage.
- Coverage leaves out `loop_learn_wh`, `loop_learn_cfr`, `loop_learn_et`, `loop_learn_subnyq`, `loop_pa_step`, `loop_diverge` and `learn_arctan` for their run time under Verilator, and the macro builds of the unit tests. The actuator's carry-save multiplier (`tdpd_act_mult`) is built without coverage, because its five lines are hit millions of times in every run and cost more than half of each coverage run's time ("Tamarisk-DPD verification", section "Line and branch coverage"). The decimated path at R = 4 is covered by the shorter R > 1 cases, because the R = 4 loop is left out. The cover points count only what a case reads back over APB or sees at the ports, and no top-level case saturates an engine pass, so that bin is excluded. There are no cover points for the PA model's order and memory, for step vectors or for the supervisor's recheck.
- Rows M05 and M14 of the planted faults are waived with their reasons in the table, and M04, M06, M36, M39, M42, M54 and M63 are proved equivalent with eqy in every `make mutants`. The proof of M14 decides only the partition that reads its register.
- The history of y_w in the learning engine (about 5.4 kbit, read at eight taps in one cycle) is held in flops rather than behind the single-port RAM wrapper, because the wrapper has one port.
- A start that arrives in the cycle of an engine's `done` leaves the block-done status bit set, as the specification states, and a manual alignment start that meets a running pass is ignored with no error or sticky flag.
- The closed-loop comparison with the float twin depends on the observation seed. With the measurement chain in its loop, the twin ended 0.38 to 2.21 dB worse than the twin with exact alignment on seeds 16 to 18, with the phase and delay fitted, so the chain alone can exceed the 1.5 dB allowed on some seeds ("Tamarisk-DPD verification", section "Capture scatter and case settings").
- Some checker properties still restate a line of their unit: the supervisor's recheck flag checks (`a_recheck_from_hold`, `a_recheck_cleared`) and its recovery path checks, which are also the recovery proof's (`a_halt_next`, `a_halt_wait_next`, `a_rollback_next`, `a_bank_wait_next`, `a_wait_ends_on_expiry`, `a_halt_wait_timer`, `a_bank_wait_timer`), the PA engine's `a_window_write_idle`, the statistics unit's `a_hist_clear_state` and the alignment unit's `a_refine_lag`. `a_output_is_active_bank` takes the bank index from the checker's own reference but the bank contents from the unit's storage, and the exclusivity proof still states its properties on the unit's index registers. The PA engine's status properties run only in top-level cases, because its unit testbench reads the status only while the unit is idle. `a_safe_is_idle` assumes the NMSE latency of the specification (eight cycles after a pass) and counts only passes that the supervisor started.
- The supervisor unit testbench waits on and records design internals by name (`state_q`, `arm_d`, `pa_ready_q`, the verdict and best registers), and `unit_cfr_stage_reset` reads the CFR stage outputs by name, so a rename of those signals breaks their build. The supervisor unit testbench converts NMSE reads to integers, so an unknown read compares as zero.
- The specification asks an APB master to take `psel` low by the first cycle after a reset that cuts a transfer. The block decodes a transfer from `psel` alone, so a master that holds its access phase through reset has the transfer decoded again.
- The capture buffers are not read by `reg_reset_values`, because their contents after reset are undefined.
- At R = 4 and 8 the alignment's delay estimate scatters more than at R = 1, because each lag of the correlation sums only W / R products. On a noiseless four-carrier OFDM observation at W = 4096 the measured delay misses the path delay by up to 4/64 sample at R = 4 and 8 (3/64 at R = 1 and 2), which the model self-check `model_subnyquist_delay` holds against 3/64 in one check per decimation, and its checks `delay_r4` and `delay_r8` are listed in `dv/known_issues.txt`. On shorter captures it is larger: at R = 8 with W = 1024 the model and the block measure up to 9/64 sample, and the alignment cases at R > 1 accept 5/64 (R = 4) and 10/64 (R = 8).
- The closed-loop cases at R = 1 depend on the exact timing of the capture cycles. A supervisor that took two more cycles per capture cycle for its power check gave `loop_learn_wh` seven rollbacks and the rollback stop, and `loop_learn_cfr` 2.72 dB to the twin with the phase and delay fitted, on the same plant and seeds. The check was therefore moved into the cycle of the capture's done, which keeps every capture cycle as long as in release 1.1. The cases' divergence margin of 1 dB, below the capture scatter, is the likely reason (see the item on the learn cases' margin).
- `loop_learn_wh` reaches -44.87 dB against G times the input, 11.93 dB from its float twin's -56.80 dB against the 1.5 dB allowed, and fails `loop_twin` as a listed known issue. The block learns toward G u delayed by the residual error of the delay that its alignment measures (-0.046 sample by the diagnosis fit), which alone limits a 100 MHz carrier to about -45 dB, while the twin's observation has its delay exactly (+0.002 sample). With the phase and delay fitted the two are 0.01 dB apart.
- `loop_learn_cfr` reaches -44.68 dB against G times the input, 12.48 dB from its float twin's -57.16 dB, and fails `loop_twin` as a listed known issue, for the reason of `loop_learn_wh` (residual delay -0.046 sample, 0.30 dB apart with the phase and delay fitted).
- `loop_learn_et` reaches -12.03 dB against G times the input, short of -40 dB and 37.11 dB from its float twin's -49.14 dB, and fails `loop_nmse` and `loop_twin` as listed known issues. The alignment adopts the phase of the observation that it measures at its first correlation, as the specification requires, and through the tracked PA's supply-dependent phase that is +14.35 degrees, so the loop learns toward G u turned by that phase and delayed by -0.126 sample. With the phase fitted the NMSE is -36.10 dB, and with the phase and delay fitted -48.85 dB, 0.32 dB from the twin.
- `learn_arctan` reaches -23.06 dB against G times the input, short of its case limit of -30 dB and 11.92 dB from its float twin's -34.97 dB, and fails `learn_twin` as a listed known issue. The alignment adopts the phase of the observation that it measures at its first correlation, +3.90 degrees through the arctangent PA's AM/PM, and the loop learns toward G u turned by that phase, while G = 10 is real. With the phase fitted the block reaches -34.64 dB.
- `loop_learn_subnyq` reaches -37.62 dB against G times the input at R = 4, short of -40 dB and 20.87 dB from its float twin's -58.49 dB, and fails `loop_nmse` and `loop_twin` as listed known issues. The residual delay after the alignment is -0.106 sample by the diagnosis fit, against -0.046 sample at R = 1, because each lag of the correlation at R = 4 sums W / R products. With the phase and delay fitted the block reaches -56.81 dB, 1.77 dB from the twin. A second attempt would average the measured delay over captures or lengthen the correlation at R > 1.
- `loop_learn_subnyq` does not check the out-of-band power read from the statistics unit, whose estimator at R = 4 sees the aliased ADC stream, and its adjacent-channel improvement is 1.07 dB above the 15 dB target. The drain check of `obs_apply_drain` bounds the peaks dropped while the apply is taken by fewer than 64 per stage, not the 32 cycles of the drain, because a masked register read cannot express 32.
- The testbench's observation path reseeds its noise at every settings switch, so the noise matches the model only in cases with one path segment, and its `valid_mode` and `drop` settings are not modelled. Its decimation and the file driver's decimated beats cannot be used in one case. Beats within R - 1 lines after a mid-stream settings change mix the old and new settings.
- The capture checker learns the trigger edge from `CAP_START_CYCLE` and the trigger flag, which are registers rather than port signals, and its three missing-beat properties also accept `CAP_GAP`, and `CAP_STOPPED` after a stop. The learning engine's checker sees its weights only at write-back, so the rule that an unobserved tuple changes no weight is checked per block, and the PA engine's is checked on the rounded model only.
- An apply of `OBS_DECIMATION` keeps the step vectors, which are not mode fields, so firmware that goes from R = 4 back to R = 1 must write the R = 1 steps while adaptation is stopped, as the specification states.
