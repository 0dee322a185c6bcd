# Tamarisk-DPD

Tamarisk-DPD linearizes one transmit chain of a 5G radio unit. It applies
crest factor reduction and a generalized memory polynomial (GMP)
predistorter to a 1474.56 Msps stream, four complex samples per cycle at
368.64 MHz, and adapts the predistorter on chip by direct learning from an
observation receiver, as derived in the thesis "An FPGA Implementation of
Adaptive Linearization of Power Amplifiers" (Sections 2.2 to 2.4). Firmware
sets modes and reads status over APB4.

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
                 +-----------------------------------------------------+
```

The specification is `doc/interface.rst`. The design review findings and
their coverage are in `doc/design_review.rst`, and the verification plan and
case format are in `doc/verification.rst`. Software uses `sw/tdpd_regs.h`,
which `sw/gen_regs.py` writes from the register map `sw/tdpd_regs.csv`. The
transaction-level model reads the same map.
The tools of the flow and their versions are listed in `tools/README.rst`.

## Features

The table below lists what is built and tested in this release.

| Unit | Built | Tested by |
|---|---|---|
| `tdpd_cfr` | Input register, two peak-cancellation stages (half-band interpolation by two, peak search across beat edges, one allocation per beat to up to eight pulse generators, each with its own copy of the stage's 256-tap pulse table, drain before an apply), hard clip with a reciprocal square-root table | `unit_cfr*`, `unit_halfband`, `cfr_*` cases |
| `tdpd_act` | Four-lane GMP of order 1 to 13, memory 0 to 7, lagging and leading cross terms, interpolated power table with 22-bit rows, output saturation count, output gain ramp | `unit_act*`, `act_*` cases |
| `tdpd_coef` | Two banks, shadow-only writes, last good bank and write protection, copy, swap, commit, confirm, rollback, identity on a structure change | `unit_coef`, `bank_refusals`, `swap_atomic`, proofs |
| `tdpd_cap` | Power-window triggered capture of u, y and the observation, aborts, overrange count, shared read port, ASAP7 fakeram mapping | `unit_cap`, `unit_cap_macros`, `capture_*` cases |
| `tdpd_align` | Correlation over plus or minus 257 lags, parabola and refinement by balanced interpolated correlations to 1/64 sample, delay hold across captures, Farrow interpolator, phase measurement, normalization, evaluate sums | `unit_align*`, `align_*` cases |
| `tdpd_pachar` | Strict complex LMS PA model of order 1 to 13 and memory 0 to 7 on eight lanes | `unit_pachar_*`, `loop_char_*` |
| `tdpd_learn` | Direct-learning gradient engine on 16 lanes: forward pass with cross terms, corrected error, shared (k + 2)\|y\|^k products, unit phasor, regrouped update, write-back and saturation abort | `unit_learn_*`, `learn_float`, `loop_learn_wh`, `learn_*` cases |
| `tdpd_sup` | Capture cycles in frozen, characterize-only and learn modes, verification against a level of accepted NMSEs and the best one, baseline, rollback, freeze, trip and timeouts | `unit_sup`, `unit_sup_nmse`, `loop_*`, `learn_*` and `stat_trip_*` cases, proofs |
| `tdpd_stat` | Output power meter and trip, 256-point windowed FFT of snapshots with one to four carrier powers and the out-of-band power, CCDF histogram, eight event counters, on the transmit input, the CFR output, the transmit output or the observation input | `unit_stat*`, `stat_*` cases |
| `tdpd_regs` | APB4 slave, shadow configuration and apply at the safe point, command and interrupt registers, unit windows | `unit_regs`, `static_*` cases |

The engines' bit-exact reference models (`dv/model/tdpd_model/pachar.py`,
`learn.py`) and the CFR and statistics parts of the model were written from
the specification without reading the RTL.

## Running

The test command is `make test`, which runs every unit testbench and every
top-level case and closes with a line `tests: N passed, N failed`. `make
lint` runs Verilator and slang on both shipped builds (behavioural RAMs and
ASAP7 macros) and renders the documents, and `make elab` reads the design
with the synthesis lint for latches, loops, and undriven or multiply driven
nets. `make formal` runs the SymbiYosys proofs of bank exclusivity, swap
atomicity and supervisor recovery (`doc/formal.rst`). `make coverage`, after
`make test`, runs the tests again under Verilator, sums line and branch
coverage per unit against 90 % and counts the test plan's cover points, each
of which must be hit or excluded with a reason (`doc/verification.rst`, "Line
and branch coverage" and "Functional cover points"). `make mutants` applies each planted fault of
`dv/mutants/mutants.tsv` (deliberate test bugs) to a copy of the tree and
runs its test. `bash .ci/run` installs the Python packages and runs lint,
test, formal, elab, the mutants and coverage. `make synth` synthesizes the
whole block and each unit for ASAP7 at the slow corner and times them at
368.64 MHz (`syn/README.rst`). It runs outside CI, as layout would. The
simulator and synthesis are called through `tools/tools.mk` only, and
`tools/README.rst` lists the tools and their versions.

The transmit model, the case generator and the float twin of the loop are
Python packages under `dv/model/` (NumPy, with SciPy for the Welch
spectrum).

## Measured results

The figures below were measured on this release by the make target named.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Input-to-output latency | 96 cycles or fewer, one value in every mode | 94 cycles in every top-level case, across modes, applies and swaps | `make test` (every top-level case) |
| Actuator error against the float GMP, same coefficients | -70 dBc or better | -86.1 dBc (100 MHz carrier), -86.1 dBc (four carriers over 400 MHz) | `make test` (`act_dbc_100m`, `act_dbc_400m`) |
| The same, sets learned by the float twin (order 13, memory 3 and 7) and orders 10 to 13 at the largest magnitudes at full-scale input | -70 dBc or better | -84.4 dBc, -84.4 dBc, -81.8 dBc | `make test` (`unit_act_dbc_twin_m3`, `unit_act_dbc_twin_m7`, `unit_act_dbc_high_order`) |
| Learning engine cycles per sample, full size | 48 or fewer | 35.5 | `make test` (`unit_learn_full`) |
| Learning engine cycles per sample, order 13, memory 3 | 24 or fewer | 23.7 | `make test` (`unit_learn_order13`) |
| PA characterization cycles per sample, full size and order 13, memory 3 | 48 and 24 or fewer | 29.2 and 23.1 | `make test` (`unit_pachar_throughput`) |
| PA model NMSE, characterize-only, Wiener-Hammerstein PA | below the programmed limit | below -32 dB within three capture cycles | `make test` (`loop_char_wh`) |
| Alignment of one 16K capture at a 4K window | 80,000 cycles or fewer | 71,200 cycles at most | `make test` (`unit_align`) |
| System NMSE against G times the input, Wiener-Hammerstein PA, order 13, memory 3, cold start, phase and delay of G u fitted (`doc/verification.rst`, "Closed loop") | -40 dB or better after 2^19 updates | -56.5 dB after 2^19 updates (-40.6 dB without the delay fit) | `make test` (`loop_learn_wh`) |
| The same, against the float twin with the same settings | within 1.5 dB | 0.3 dB from the twin's -56.8 dB | `make test` (`loop_learn_wh`) |
| Adjacent-channel power improvement, 100 MHz carrier, CFR clip only | 15 dB or more | 15.4 dB | `make test` (`loop_learn_wh`) |
| Adjacent-channel power improvement, 100 MHz carrier, CFR with both peak-cancellation stages and the clip | 15 dB or more | 16.2 dB (the case fails its commit budget and twin margin, see known issues) | `make test` (`loop_learn_cfr`) |
| NMSE after a PA gain and AM/PM step mid-learning, after rollback and resumed learning | -30 dB or better (case limit) | -34.1 dB | `make test` (`loop_pa_step`) |
| System NMSE against G times the input, arctangent PA (G = 10), order 13, memory 0, 79,280 updates | -30 dB or better and within 1.5 dB of the float twin (case limit) | -35.9 dB, twin -34.8 dB | `make test` (`learn_arctan`) |
| PAPR at 1e-4 CCDF and EVM with CFR (input PAPR 9.62 dB) | 7.5 dB and 3 % or below | 7.44 dB and 2.66 % (100 MHz carrier), 7.44 dB and 2.75 % (four carriers over 400 MHz) | `make test` (`cfr_papr_100m`, `cfr_papr_400m`) |
| PAPR at 1e-4 read from the CCDF histogram, against NumPy on the same samples | no target | 9.74 dB against 9.69 dB | `make test` (`stat_ccdf`) |
| Line and branch coverage of the RTL, generated tables and checkers left out | 90 % of lines and of branches in every unit | 99.1 % of lines and 97.4 % of branches over all units, lowest unit 97.0 % of lines (`tdpd_coef`) and 94.3 % of branches (`rtl/common`) | `make coverage` |
| Functional cover points of the test plan, summed over the coverage runs | every bin hit, or excluded with a reason | 152 of 153 bins hit, the other (`event_group.supervisor_event.saturated`) excluded | `make coverage` |
| Out-of-band power of the observation input read from the statistics unit, before and after learning | at least 10 dB lower (case limit) | 23.43 dB lower | `make test` (`loop_learn_wh`) |

### Synthesis

The table below gives cells, area and slack at 368.64 MHz (2,713 ps) at the
ASAP7 slow corner, from `make synth`, which synthesizes the whole block and
then each unit alone. The estimate is the synthesis tool's estimate of the
layout (wires, clock tree and the buffers that layout inserts), and `make
synth` passes only when every run meets the clock by it. The worst slack and
the count of negative endpoints come from its timer with ideal clocks and
unbuffered nets. Every run meets the clock by the estimate, most of them
with little margin.

| Run | Cells | Area (um2) | Estimate slack (ps) | Worst slack, ideal (ps) | Negative endpoints |
|---|---|---|---|---|---|
| `tdpd_top` | 2,641,968 | 473,366 | +8 | -440 | 7,654 |
| `tdpd_act` | 1,149,424 | 173,309 | +39 | -367 | 3,968 |
| `tdpd_learn` | 865,303 | 125,030 | +96 | -292 | 3,289 |
| `tdpd_cfr` | 279,533 | 48,199 | +56 | -170 | 82 |
| `tdpd_align` | 167,733 | 25,076 | +5 | -233 | 126 |
| `tdpd_pachar` | 160,083 | 23,429 | +3 | -139 | 929 |
| `tdpd_coef` | 50,271 | 7,610 | +164 | +495 | 0 |
| `tdpd_stat` | 30,756 | 9,952 | +65 | -54 | 3 |
| `tdpd_cap` | 11,938 | 67,780 | +242 | -17 | 3 |
| `tdpd_sup` | 7,594 | 1,024 | +63 | +2 | 0 |
| `tdpd_regs` | 6,550 | 888 | +42 | +72 | 0 |

The latest paths of the estimate run through the learning engine's output
tree (`u_learn.u_array.u_bins`) in the whole block, the correlator's lane
products in the alignment unit, and the update products in the PA engine.
By the ideal timer the whole block's worst paths are the learning engine's
gradient products (-440 ps), the actuator's coefficient-times-row products
(-278 ps) and the statistics butterfly's window products (-155 ps).

## Known issues

Each line gives an issue and its reason.

- The closed-loop case `loop_learn_wh` meets its targets only with the correlation window at its widest (4096 samples). With 2048 samples it ended 1.6 dB short of the float twin, and twin runs put about 1 dB of that on the per-capture scatter of the fractional delay estimate (up to 3/64 sample). A delay held across captures (`ALIGN_DELAY_SHIFT`) was built to remove the scatter, but every held or smoothed setting made the loop worse (4 to 6 dB short), so the cases keep the delay of every correlation (`doc/verification.rst`, "Delay hold and the measured NMSE"). Its adjacent-channel improvement (15.4 dB) has little margin.
- The NMSE figures of the closed-loop cases fit the delay of G u as well as its phase, because the loop linearizes toward the delay its alignment measures, which includes the PA's own apparent delay. Without the delay fit `loop_learn_wh` measures -40.6 dB.
- The closed-loop case with peak cancellation on, `loop_learn_cfr`, improves the adjacent channel by 16.2 dB and reaches -55.0 dB with the delay fitted, but makes only 33 of its 34 commits within its cycle budget, rolls back 8 times (fewer than 8 required) and ends 1.8 dB short of its float twin, where 1.5 dB is allowed. It is listed in `dv/known_issues.txt`.
- `make synth` meets 368.64 MHz by the synthesis estimate of the layout in every run, but with little margin: the whole block by 8 ps, the alignment unit by 5 ps and the PA engine by 3 ps. Runs of one unit on nearly the same RTL moved by up to 40 ps, because synthesis trades spare time for area. The timer with ideal clocks and unbuffered nets shows negative slack down to -440 ps (the learning engine's gradient products), -367 ps in the actuator and -233 ps in the alignment unit, on wide multiplies and high fan-out nets that layout must buffer.
- No layout has run (`make pnr` is not built), so there is no routed timing, equivalence check of a routed netlist or gate-level test. The full block is about 2.6 million cells, far past the 40,000-cell layout size, and no reduced-size configuration is set up yet.
- The synthesis lint still warns that some array reads could pass the end of their arrays in `rtl/cfr/tdpd_cfr_gen.sv` and in the alignment unit's reader, refinement and CORDIC. Whether they can be reached is not checked there. The warned reads of the engines, banks, capture and register file were checked, made in range by construction and given assertions.
- The PAPR target is met with little margin (7.44 dB against 7.5 dB). In the model alone, six other stimulus seeds gave 7.44 to 7.45 dB and EVM up to 2.86 %.
- The mixed-set check follows two learned sets only in `learn_set_change`, where both are read back through the bank windows. The other learning cases see only changes to or from the identity set.
- Two clamps of the learning datapath (rho and R) cannot be reached with 16-bit samples, and the clamp of the alignment's applied delay cannot be reached either, so no test reaches them.
- Coverage leaves out `loop_learn_wh`, `loop_learn_cfr`, `loop_pa_step` and `learn_arctan` for their run time under Verilator, and the macro builds of the unit tests. The cover points count only what a case reads back over APB or sees at the ports, and no top-level case saturates an engine pass, so that bin is excluded. There are no cover points for the PA model's order and memory or for step vectors.
- The specification does not fix the first edge at which the statistics unit uses an applied value, so the statistics cases place each apply within a spread of 64 cycles and check only reads that every placement decides.
- Rows M04, M06 and M27 of the mutant table are proved equivalent with eqy, and rows M05 and M14 are waived with their reasons in the table. The equivalence proof of M14 decides only the partition that reads its register.
