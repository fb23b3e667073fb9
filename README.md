# Badalona-TIADC

Release 1.1: release 1.0 with the out-of-band solver of gain and skew.

Background calibration engine for a 16-way time-interleaved 12-bit converter at
7.2 GS/s. Every cycle of one 450 MHz clock the engine takes one code from each
of sixteen sub-ADC lanes, corrects offset, gain and sampling skew, and sends the
sixteen corrected 12.4 samples as one AXI4-Stream beat at a fixed latency.
Calibration runs in the background on windows of the corrected output, and
coefficient changes land on exact sample indices. Registers sit on APB4.

```
                  +------------------------------------------------------------+
 adc_code[16x12]  |  stage 1       stages 2-5      stages 6-15      stage 16    |  m_axis_tdata[256]
 adc_ovr[16] ---->| timebase ----> front --------> skewfir -------> egress ---->|  m_axis_tuser
 sysref           | counter,       offset, gain    15-tap d[n],     TUSER,      |  m_axis_tvalid
                  | sideband       per lane        c*d per lane     stats tap   |
                  | events                         (corrector only)     |       |
                  |    ^   |           ^                ^               v       |
                  |    |   |           |                |            stats      |
                  |    |   |           +---- loop ------+--- trim   (lane sums, |  dtc_code[16x7]
                  |    |   +--- fire --> (sequencer,       (q, c,    G at two  |  dtc_update[16]
                  |    |                  offset loop,      DTC      instants, |
                  |    |                  solver)           strobes) B, C, M)  |
                  |    +--- regs <------------------------------ snapshot       |
 APB4 <---------->|       (shadows, commit, status,           (1024 beats,     |--> irq
                  |        read-back)                          raw or output)   |
                  +------------------------------------------------------------+
```

## Features

- Two variants from one source (`TRIM_ONLY` parameter): the corrector with a
  latency of 16 cycles and trim-only with 6, both fixed after every reset and
  SYSREF realignment.
- Per-lane offset (1/16 LSB) and gain (16-bit, +-3.125 %) correction with
  rounding, saturation and overrange propagation.
- First-order Farrow skew correction in the corrector: a 15-tap antisymmetric
  differentiator across beat boundaries, built from signed-digit terms and a
  carry-save tree, and a per-lane 16-bit coefficient.
- Windowed, double-buffered 56-bit saturating statistics per lane: sum, power,
  adjacent-lane mean-square difference, skew sensitivity and overrange count.
- Out-of-band statistics in both variants: a 193-tap residual filter G,
  modulated to Nyquist and written in signed digits, evaluated at full rate
  at two instants of every beat on an aligned history, split into lane parts
  for the corrected output and for a 33-tap skew regressor of the statistics'
  own. They give the gradients B_k and C_k of the guard-band energy, its
  Nyquist sums and the moments of every lane pattern. Trim-only applies its
  fine correction c = T - qQ to its statistics path, off the output path.
- An out-of-band solver per lane pattern (hybrid mode, the reset default):
  16-point transforms of B and C on two multipliers, a leaky moment average,
  pattern tests, one sign step per real degree of freedom in the direction of
  the Newton step, the inverse transform by constant twiddles, and a fallback
  to the in-band errors. Every pattern falls back when one pattern's band
  holds no input of its own, as on a tone. A pattern whose own input does
  not resolve its gain from its skew against the power of the other bands,
  or whose band has no skew sensitivity, falls back alone. The loop keeps the corrections it wants
  beyond the clamps and applies the held part in the statistics path.
  Statistics-only and out-of-band-only modes are selected by CAL_CTRL.MODE.
- Sign-LMS offset loop referenced to lane 0, and in statistics-only mode the
  lane-wise gain and skew loops of release 1.0, with step gears, leak,
  midrange re-centering, saturating integrators and eight qualification
  rules (FRZ_GUARD stops the solver on a signal in the guard band), on a
  window schedule with a pseudo-random gap.
- The total skew is integrated and whole DTC steps are handed over to the DTC
  without a step at the output. Trim-only codes follow the total by the same
  window rule, and in statistics-only mode by a bracket-and-hold rule that
  does not hunt between two codes.
- 64-bit sample timebase with SYSREF capture, one-shot and continuous
  realignment, and timestamp markers in TUSER.
- Shadowed coefficients and configuration with dirty bits, committed
  atomically at a programmed sample index across all sixteen lanes, with DTC
  strobes ahead of the landing by the programmed apply latency. The DTC port
  is driven straight from flops.
- A 1,024-beat snapshot buffer of the corrected output or the raw input,
  started at once, at a sample index or at the next marker, read back over
  APB with two wait states. It sits in a single-port RAM wrapper that maps to
  four `fakeram7_256x256` macros on ASAP7.
- APB4 register file with sticky status, interrupt, counters and read-back,
  and a C header in `sw/bdl_regs.h`. PRDATA, PREADY, PSLVERR and irq are
  driven straight from flops, and a read returns the values held two cycles
  before it completes.

The specification of the ports and registers is `doc/interface.rst`, the
design review is `doc/design_review.rst`, the test plan is
`doc/test_plan.rst` and the residual filter note, with the model study of
the out-of-band solver and the information bound, is
`doc/residual_filter.rst`.

## Running

```
make ci
```

runs lint, elaboration, the test suite, the coverage report, the unit
testbenches, the formal proofs and the mutant table, and is what `.ci/run`
calls on a clean clone. On 8 cores, with a layout run and the long noise
and sweep runs beside it, `.ci/run` took 94 minutes on a clean clone, of
which the mutants took 914 s, against a target of half an hour. The solver
statistics make the top-level testbench build and run about twice as long
as in release 1.0.
The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with bitwuzla and yices, eqy, g++ and Python 3 with
NumPy.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both variants |
| `make elab` | Yosys elaboration of both variants, failing on any latch, logic loop, undriven or multiply driven net, and on any cell other than a flop driving the DTC port, the APB response or irq |
| `make test` | builds both testbenches with coverage and runs the CI suite against the C++ model. A run listed in `dv/known_failures.txt` is excused only for the FAIL message its line names, and any other failure of it fails the target |
| `make coverage` | line, branch and cover-point report over the data of the last `make test` |
| `make unit` | the unit testbenches (`unit-stats`, `unit-loop`, `unit-timebase`, `unit-skewfir`, `unit-sol-front`, `unit-sol-parts`, `unit-loop-solver`, `unit-solver`) |
| `make formal` | SymbiYosys proofs of commits, handovers, snapshot triggers and the window schedule |
| `make mutants` | the mutant table in `dv/mutants`, each fault planted in a copy and run against its test (`mutants-ci` in CI) |
| `make test-long` | the long runs (2^21-cycle noise and soak runs, extra seeds), outside CI |
| `make model-test` | self-test of the transaction model |
| `make model-acquire`, `make model-study` | acquisition and residual-skew runs of the model alone on the testbench's sub-ADC models |
| `make synth` | ASAP7 synthesis of both variants and slow-corner timing (outside CI) |
| `make pnr` | layout unit by unit, or one lane of the large units, from the same config and SDC (outside CI) |
| `make gate-reset`, `make gate-test` | gate-level runs of the netlist left by `make synth` (outside CI) |

## Measured results

Every top-level test compares TDATA, TUSER, TVALID, the DTC port and every APB
response with the transaction model, cycle by cycle. Unless a row says
otherwise, the runs start from the reset configuration with no register
write. Figures are for both variants unless a variant is named, and the test
is given in parentheses.

| figure | measured | target | make target |
| --- | --- | --- | --- |
| latency, after every reset and SYSREF realignment (`passthrough`) | 16 cycles corrector, 6 cycles trim-only | exactly 16 and 6 | `make test` |
| APB responses and irq from flops, with reads in and just after a realignment, commits armed one to three cycles after one, and the first access after reset (`apb_realign_reads`, `apb_commit_after_realign`, `apb_first_access`, `apb_irq`, `apb_back_to_back`, `apb_window_end`) | equal to the model on every edge, both variants | as specified | `make test` |
| zero coefficients (`passthrough`) | output equals code x 16 on every beat | exact passthrough | `make test` |
| worst interleaving spur, offset and gain mismatch, 8 tones at -1 dBFS from 100 MHz to 3.2 GHz, each converged on itself with acquisition gears programmed (`spur_sweep +tone=0` to `7`) | 3199.8 MHz: -98.2 dBFS corrector, -101.5 dBFS trim-only; the other seven tones: -100.4 to -102.7 dBFS corrector, -98.2 to -104.6 dBFS trim-only | -78 dBFS | `make test` (3199.8 MHz), `make test-long` (the others) |
| worst spur with offsets, gains and skews (+-2 ps) at their limits, each of 8 tones from 100 MHz to 3.2 GHz converged on itself for 1400 windows from reset (`spur_sweep_skew +tone=0` to `7`) | corrector -101.9 to -105.8 dBFS (worst on 3199.8 MHz, 0.68 to 13.87 fs rms), every pattern fallen back; trim-only -104.1, -94.5 and -89.2 dBFS on tones 0 to 2, tones 3 to 7 not run | -78 dBFS | `make test-long` |
| one -1 dBFS tone (less 2 % and 20 LSB) at 100.1, 799.9 and 1000.1 MHz from reset, offsets, gains and skews injected, hybrid mode (`solver_tone_fallback`) | every pattern falls back on every solve after the warm-up (SOLVER_STATUS 0x1FE); worst spur -100.5, -103.4 and -102.1 dBFS corrector after 240 windows, -98.3, -88.6 and -86.5 dBFS trim-only after 600 windows | -78 dBFS | `make test` |
| four tones at 209.9, 1129.9, 1990.0 and 2870.0 MHz, six at 174.1, 384.2, 879.7, 1692.7, 2114.5 and 2941.4 MHz, and eight at 130.0 to 2820.1 MHz, each set filling every pattern's band, summing to -1 dBFS less 2 % and 20 LSB, offsets, gains and skews injected, hybrid mode from reset, 48 windows (`solver_few_tones`) | every pattern falls back on every solve after the warm-up (SOLVER_STATUS 0x1FE) on all three sets, skew error unmoved at 1,249.15 fs rms; gain error from 6,868.5 to 383.1, 383.1 and 380.1 ppm rms; worst spur -55.4, -58.7 and -61.6 dBFS against -53.8, -57.2 and -59.9 dBFS in statistics-only mode; no growth of either error after the warm-up, both variants | no growth after the warm-up (5 % allowed), worst spur within 3 dB of statistics-only mode | `make test` |
| a -10 dBFS tone at 1300.0 MHz over noise of 300 LSB rms flat to 3.0 GHz, offsets up to 10 LSB, gains up to 1 %, skews up to 2 ps, 40 windows from reset (`solver_tone_noise`) | every pattern solved (SOLVER_STATUS 0); skew error from 1,249.15 to 132.86 fs rms (trim-only 221.80), gain error 1,408.5 ppm rms | at most half the injected skew error | `make test` |
| the same mismatch on noise of 300 LSB rms flat to 2.8 GHz and stopping at 3.0 GHz, 48 windows from reset (`solver_noise_edge`) | every pattern falls back on all 41 solves after the warm-up (0x1FE); gain error from 4,133.0 to 2,532.7 ppm rms (4,307.7 at worst), skew error unmoved at 1,249.15 fs rms, both variants, neither growing after the warm-up | no growth after the warm-up (5 % allowed) | `make test` |
| a pattern-1 gain error of 2,000 ppm alone, held, on 192 tones of 30 LSB rms to 3.2 GHz, 120 windows (`solver_gain_coupling`) | pattern 1 solved on 113 of 113 updates, mean pattern-1 skew signs +0.257 and +0.150 (imaginary), both variants | each within 0.5 of zero | `make test` |
| residual skew on a -1 dBFS tone from +-2 ps, 240 windows (`skew_converge`) | 4.16 fs rms corrector, 18.4 fs rms trim-only | 10 fs rms | `make test` |
| residual skew on white noise band-limited to 3.2 GHz, 2^21 cycles, skews, gains and offsets injected, 0.3 LSB rms of thermal noise per sub-ADC (`solver_residual`, seeds 1 to 3, every pattern solved) | corrector 5.37, 9.70 and 5.23 fs rms (under 10 fs from window 187, 306 and 230 of 431), gain error 84.5, 181.2 and 107.4 ppm rms; trim-only 18.47, 16.60 and 15.01 fs rms | 10 fs rms | `make test-long` |
| residual skew under a drift of 1 fs per 2^16 cycles on the same noise, worst after 2^21 cycles (`solver_drift`, seeds 1 to 3) | corrector 16.55, 10.86 and 11.53 fs rms; trim-only 24.95 fs rms (seed 1) | 15 fs | `make test-long` |
| output step at a trim handover, 3.2 GHz tone under drift, corrector (`handover_drift`, `handover_lapply127`) | statistics-only mode 0.37 LSB worst over 17 handovers, 0.35 LSB over 15 with L_apply = 127; hybrid 0.86 LSB over 43 and 0.85 LSB over 24 | under 1 LSB | `make test` |
| handover under the specified drift of 1 fs per 2^16 cycles, 3.2 GHz tone, corrector, statistics-only mode (`handover_drift` seed 2, release 1.0 figure) | 17 handovers, 0.35 LSB worst step, residual 18.4 fs rms worst over the run and 2.5 fs rms at its end | under 1 LSB | `make test-long` |
| offset and gain acquisition from +-20 LSB and +-2 %, lane 0 at +2 % and lane 9 at -2 % (`cal_converge`) | within bound after 48 (offset) and 132 (gain) windows, 0.028 LSB rms and 47.4 ppm rms left | | `make test` |
| residual skew, bowed profile 20 k (16 - k) fs, statistics-only mode (`skew_bowed`) | 2.99 fs rms corrector, 15.2 fs rms trim-only | | `make test` |
| acquisition with the largest start step, 2^31, statistics-only mode (`skew_large_step`, corrector) | 0.56 fs rms, 1124 handovers | | `make test` |
| tone at 3.55 GHz in hybrid mode (`solver_nyquist`) | FRZ_GUARD and FRZ_SENS on all 40 windows, no gain or skew moved | loops freeze near Nyquist | `make test` |
| solver run time from the statistics bank copy, L_apply = 127, 512-beat gap (`unit-loop`, `solver_readiness`) | 257 cycles, 47 cycles ahead of the decision | ready by X - L_apply - 1 | `make unit`, `make test` |
| trim-only code between two DTC steps, statistics-only mode (`trim_settle`) | last code move on update 9, no strobe over the next 40 updates | no hunting | `make test` |
| trim-only code between two DTC steps on noise, hybrid mode (`solver_trim_noise`) | 18.31 fs rms, no code change over 40 updates after 2^21 cycles | no hunting | `make test-long` |
| false gain pattern, tones not coherent with the windows (`gap_dither`, `gap_dither_alias_10`, `gap_dither_alias_20`) | 63 ppm, 34 ppm, 32 ppm | | `make test` |

Trim-only has no digital part to hand over, so each of its code moves is an
uncompensated step of one DTC step at the output. The handover runs drift at
16 fs per 2^16 cycles to get handovers in a short run, and bound the change
of q Q + c at a handover by the largest difference of two lanes' steps in
one update (2 steps in statistics-only mode, 14.03 in hybrid). `spur_sweep`
programs acquisition gears for offset and gain (windows of 4096 beats, start
exponents of 18 and 24, a gear step every 6 windows) and then waits 224
windows for the reset skew gear to reach its final step.

The transaction model alone gives the residual skew of the reset
configuration on nine seeds of the study's noise (`make model-study
MODEL_STUDY_ARGS="--seed=N --drift=1 --drift-cycles=2097152"`): 6.76, 7.19,
8.20, 8.41, 8.56, 6.33, 7.06, 4.88 and 7.48 fs rms after 2^21 cycles, and
10.81, 10.59, 12.09, 12.31, 13.71, 10.41, 11.85, 13.41 and 11.99 fs rms worst
under drift. Every pattern is solved on every warm window of these runs. The
residual filter note has the forms that were not taken.

### Coverage

`make test` builds both testbenches with Verilator line, branch and
cover-statement coverage, and every run writes its own coverage file.
`make coverage` merges the CI suite over both variants and fails when a unit
is under 90 % of lines or of branches, when a cover point is missed that is
not listed in `dv/known_failures.txt`, or when a run has no data or data older
than its testbench. The report is `build/coverage/report.txt`.

| unit | lines | branches |
| --- | --- | --- |
| bdl_front | 65 of 65 | 33 of 33 |
| bdl_stats (with the solver statistics) | 699 of 701 | 513 of 517 |
| bdl_loop (with bdl_loop_solver) | 1854 of 1854 | 1054 of 1058 |
| bdl_skewfir | 95 of 95 | 45 of 45 |
| bdl_trim | 478 of 478 | 381 of 381 |
| bdl_timebase | 187 of 187 | 69 of 69 |
| bdl_regs (with bdl_snap) | 499 of 499 | 441 of 441 |
| bdl_egress | 24 of 24 | 15 of 15 |
| target | 90 % | 90 % |

Of the 179 cover points, 177 are hit. The two misses are in the known
issues: accumulator saturation (`c_acc_saturated`) and the trim's
saturation of a solver load (`c_load_saturated`).

`dv/coverage/exclusions.txt` leaves out constant functions, which run only
during elaboration, and two branches that cannot occur at the shipped
parameters. It also lists functions that return from inside a branch, which
Verilator 5.052 counts wrongly, with the cover points that measure the same
behaviour instead. The cover points are listed in the test plan. Coverage
about doubles the CPU time of the build and of the suite.

### Proofs

`make formal` runs the following SymbiYosys tasks at the shipped sizes. Every
property also runs as a concurrent assertion of a bound checker in every
simulation.

| task | what it proves | depth | result |
| --- | --- | --- | --- |
| `prove_full`, `prove_small` | the lead check of an access is exact, every commit fires once on its cycle, lands on lanes f to 15 of cycle n and lanes 0 to f-1 of cycle n+1 exactly once each, strobes the DTCs L_apply cycles ahead, and never fires after a cancel or a realignment up to its firing cycle | k-induction, depth 6 | proven, unbounded |
| `prove_handover` | on every handover and committed code move, for every lane, every L_apply and every lane offset, the DTC is strobed exactly L_apply cycles ahead of the landing, c changes on the landing sample and on no other, and q Q + c is held | k-induction, depth 1 | proven, unbounded |
| `snap_prove_corrector`, `snap_prove_trim_only` | a capture fires on the cycle given for each trigger, an index capture starts on the beat holding sample N, a cancelled capture never starts, and buffer beat j holds beat s + j | k-induction, depth 6 | proven, unbounded |
| `window_prove` | a window closes on its beat W - 1, the next starts G + 1 beats later, and without a commit holding the schedule a window closes within W + 1023 beats | k-induction, depth 4 | proven, unbounded |
| `cover_small`, `snap_cover`, `window_cover` | the harnesses reach landings at f = 0 and f not 0, cancels, realignments, every trigger and a window close | bounded cover, 24, 20 and 12 steps | every cover reached |

The handover proof takes the multiply of a committed q Q from the trim's own
pipeline registers and checks its operands, but does not prove the multiply.
Its cover task reaches a handover only at step 42, in about half an hour, and
is run by hand (`make formal FORMAL_TASKS=bdl_trim_handover:cover_handover`).
The assumptions of every harness are listed in `dv/formal/README.md`.

### Mutants

`make mutants` runs the 30 active rows of the mutant table in `dv/mutants`,
which are deliberate test bugs, each planted in a copy of the RTL: 25 are
killed, m01, m37 and m38 are proved equivalent with eqy on every run, and m11
and m13 are waived with their reasons in the table. `make ci` runs all 30 rows
(`make mutants-ci`). With the solver in, no row lost its line, so none left the table and
none was drawn, and 18 rows moved with their lines. `make mutants-ci` gave
the same 25 kills, 3 equivalents and 2 waivers in 555 s.

### Synthesis

`make synth` (ASAP7, 2,222 ps, slow corner after synthesis, data pins
only) gave the following for release 1.0, before the solver. Neither
variant has been synthesized whole since. With PRDATA, PREADY, PSLVERR
and irq driven from flops, the path from the realignment to PRDATA (19 ps
and 65 ps before) is gone, and the worst path of either variant runs from
the APB address into the loop sequencer.

| unit | corrector cells | corrector slack | trim-only cells | trim-only slack |
| --- | --- | --- | --- | --- |
| bdl_stats | 234,243 | 669 ps | 148,991 | 810 ps |
| bdl_skewfir | 129,266 | 1308 ps | | |
| bdl_trim | 41,779 | 952 ps | 66,927 | 634 ps |
| bdl_loop | 45,136 | 417 ps | 45,042 | 465 ps |
| bdl_front | 40,374 | 829 ps | 40,374 | 829 ps |
| bdl_regs | 17,304 | 738 ps | 17,427 | 729 ps |
| bdl_snap | 5,873 | 1012 ps | 5,814 | 982 ps |
| bdl_timebase | 4,696 | 511 ps | 4,784 | 543 ps |
| bdl_egress | 2,218 | 1901 ps | 2,218 | 1901 ps |
| top level | | 1306 ps | | 1315 ps |
| total | 520,894 | 417 ps | 331,583 | 465 ps |

A unit's slack is that of the paths ending in it, so paths from ports and
other units are counted in the unit they reach. The target is no negative
setup slack at the slow corner, and every path of both variants also keeps
more than 15 % of the period (333 ps). Synthesized alone (`make synth
SYN_UNIT=bdl_skewfir`), bdl_skewfir takes 87,344 cells. In release 1.0 the
lane-wise out-of-band correlations took about 90,000 cells of the
corrector's bdl_stats, and the trim-only bracket-and-hold about 26,000 of
its bdl_trim.

With the solver, bdl_stats was synthesized alone for the corrector
(`make synth SYN_UNIT=bdl_stats SYN_VARIANTS=corrector`). The table below
gives that run and the split of its cells, which is estimated from generic
gate counts per module, since the mapped netlist is flat.

| part of bdl_stats | cells | worst setup slack |
| --- | --- | --- |
| whole unit, first attempt | 732,948 | -180 ps, on the held correction of the statistics path |
| whole unit, second attempt, with a register at the input of the statistics path | 744,439 | +258 ps, in the lane statistics' SENS and POWER accumulators |
| statistics-path front (33-tap regressor about 155,000, held multiplies about 60,000) | about 220,000 | |
| lane-part engine (history, signed-digit class sums, rotation) | about 220,000 | +926 ps |
| products, B, C and Nyquist sums | about 130,000 | +461 ps |
| moment engine | about 55,000 | +385 ps |
| lane statistics and their bank | about 90,000 | +335 ps |
| control, bank and read port | about 20,000 | +664 ps |

Synthesized alone with that register (`make synth
SYN_UNIT=bdl_stats_sol_front`), the front takes 185,436 cells at +668 ps
for the corrector and 277,880 cells at +574 ps for trim-only, whose front
forms both the 15-tap and the 33-tap differentiator. Every path of the
second run keeps a positive slack, but the worst 12 paths keep less than
15 % of the period (333 ps). Trim-only's bdl_stats has not been synthesized
whole. The study's estimate for the
lane parts and products was about 245,000 cells against about 350,000 here.

The table was taken before the commit lead check moved from bdl_regs into
bdl_timebase. The layout run below synthesizes bdl_timebase alone to 4,546
cells after the move, against 4,696 before. `make synth` of both variants
passed on the RTL before the lane parts kept 4 more bits and before bdl_loop
and bdl_trim were split, and has not been run since. The modules split out
of them were synthesized alone (`make synth SYN_UNIT=<module>
SYN_VARIANTS=<variant>`), with the figures of the layout table below. The
moment engine synthesized alone and flattened takes 72,375 cells at +398 ps
(65,084 before the finer lane parts).

### Place and route

`make pnr` runs the stock ORFS flow on ASAP7 from `syn/config.mk` and
`syn/constraint.sdc`. Each layout is its own target (`make
pnr/<variant>/<unit>`), and `make -j4 pnr SYN_CORES=2` runs them side by
side, each running the flow serially. `make pnr` runs every layout, even past
a failed one, and fails if any layout fails. bdl_front, bdl_skewfir and
bdl_stats are laid out as one lane module each (`bdl_front_lane`,
`bdl_skewfir_lane`, `bdl_stats_lane`), and the solver statistics as their
lane, class, history, correction, differentiator and moment modules. Their
shared control (`bdl_front`, `bdl_skewfir`, `bdl_stats`, and the rotation and
bank of the solver statistics) is timed with the whole unit by `make synth`
only. bdl_loop and bdl_trim are laid out as every module under them, whose
parents only instantiate and wire. Every layout is
elaborated with the parameters that its instance has in the variant, which
`syn/syn.mk` lists per unit and variant. A unit whose RTL and parameters are
the same in both variants is laid out once, and its row serves both.

- The statistics differentiator lane is laid out as the 33-tap regressor of
  the statistics path (HALF = 16), which both variants hold, and as the
  15-tap differentiator (HALF = 7) that the trim-only statistics front forms
  in place of the skew filter.
- The class sums and the histories are laid out in a y form and a d form
  (15 and 17 bits). The class sums are laid out for residue 0, whose 13 taps
  make it the largest of the sixteen residues.

Every layout is timed on its own propagated clock tree, so the port delays
are given against the clock at one flop of the unit, the reference flop, and
not against the ideal edge. The unit's insertion delay to that flop then
cancels. The reference is the first flop cell by name in the synthesized
netlist. Every data input has a maximum delay of 30 % of the period and a
minimum of 0, so an input may change on the reference edge itself. Every
output has a maximum delay of 30 % and a minimum of -2.5 % (-56 ps), which
means that it must hold its old value for 56 ps after the reference edge.
That is the skew the chip's clock tree must keep between the reference flops
of all units. The board reset is a false path only in bdl_reset_sync
(`rst_async_n`) and in bdl_top (`rst_n`), and the synchronized reset is timed
in every other unit.

Hold is repaired with 20 ps to spare, and with 60 ps in bdl_snap, where
detailed routing took more than 30 ps back on the write data into the RAM
macros. The repairs after the clock tree may insert hold buffers up to half
the instance count (`syn/repair.tcl`), because the resizer's default limit
of 20 % stopped the units with hundreds of registered ports in CTS.

`syn/report.tcl` reads the routed database, its parasitics and the router's
DRC report. It prints setup and hold slack at the slow (WC) and fast (BC)
corners and the number of data ports whose delays in the final SDC are not
exactly one minimum and one maximum of the budget, from the one reference
flop. It also prints the clock insertion delay at the register clock pins
and the clock arrival at the reference flop (each as the least, at BC, and
the most, at WC), the unrouted nets and the DRC count. The report fails when
a section is missing or a figure fails. The target is every net routed, no
router DRC violation, no negative setup or hold slack at either corner at
450 MHz, and every port on budget. The clock insertion and the reference
arrival are printed for the chip's clock tree and are not bounded.

| unit | variant | cells after synthesis | setup WC | hold WC | setup BC | hold BC | clock insertion | reference | result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| bdl_reset_sync | both | 5 | 1381.1 ps | 73.7 ps | 1475.1 ps | 21.0 ps | 22.7 to 48.2 ps | 22.7 to 48.0 ps | signed off |
| bdl_timebase | both | 4,546 | 167.1 ps | 34.8 ps | 550.8 ps | 15.4 ps | 67.4 to 154.6 ps | 68.5 to 146.3 ps | signed off |
| bdl_front_lane | both | 2,741 | 175.7 ps | 44.3 ps | 922.5 ps | 14.3 ps | 51.7 to 126.1 ps | 53.9 to 121.1 ps | signed off |
| bdl_skewfir_lane | corrector | 5,629 | 572.4 ps | 42.9 ps | 1111.3 ps | 19.5 ps | 60.4 to 129.3 ps | 63.0 to 124.7 ps | signed off |
| bdl_egress | both | 2,218 | 930.0 ps | 37.1 ps | 1216.5 ps | 16.4 ps | 63.5 to 146.9 ps | 68.6 to 144.1 ps | signed off |
| bdl_regs | corrector | 15,227 | 137.1 ps | 19.2 ps | 547.6 ps | 12.1 ps | 86.3 to 185.4 ps | 99.4 to 181.1 ps | signed off |
| bdl_regs | trim-only | 15,069 | 71.7 ps | 53.1 ps | 525.9 ps | 9.8 ps | 89.2 to 184.2 ps | 94.1 to 178.0 ps | signed off |
| bdl_snap | corrector | 5,646 (four of them RAM macros) | 143.5 ps | 131.7 ps | 544.8 ps | 49.6 ps | 120.3 to 238.7 ps | 122.9 to 208.7 ps | signed off |
| bdl_snap | trim-only | 5,709 (four of them RAM macros) | 77.7 ps | 69.8 ps | 524.2 ps | 42.7 ps | 96.8 to 296.8 ps | 128.6 to 217.3 ps | signed off |
| bdl_stats_lane | both | 6,275 | 567.5 ps | 40.1 ps | 1111.7 ps | 17.3 ps | 57.9 to 121.6 ps | 61.0 to 117.8 ps | signed off |
| bdl_stats_sol_correct | both | 4,151 | 381.0 ps | 35.8 ps | 1012.2 ps | 16.1 ps | 56.3 to 121.6 ps | 57.3 to 120.0 ps | signed off |
| bdl_stats_sol_diff_lane, HALF = 16 | both | 8,263 | 346.5 ps | 74.5 ps | 986.6 ps | 25.1 ps | 45.4 to 97.1 ps | 46.6 to 94.9 ps | signed off |
| bdl_stats_sol_diff_lane, HALF = 7 | trim-only | 4,021 | 554.7 ps | 61.8 ps | 1088.3 ps | 17.3 ps | 46.7 to 118.3 ps | 47.7 to 116.5 ps | signed off |
| bdl_stats_sol_class, y | both | 2,571 | 593.3 ps | 47.8 ps | 1108.8 ps | 22.7 ps | 34.7 to 72.4 ps | 35.7 to 71.9 ps | signed off |
| bdl_stats_sol_class, d | both | 2,982 | 587.0 ps | 69.5 ps | 1103.9 ps | 25.7 ps | 35.9 to 76.6 ps | 37.1 to 75.9 ps | signed off |
| bdl_stats_sol_history, y (25 % core) | both | 21,258 | | | | | | | not finished, see below |
| bdl_stats_sol_history, d (25 % core) | both | 23,444 | | | | | | | not finished, see below |
| bdl_stats_sol_lane | both | 13,256 | 422.2 ps | 46.4 ps | 1032.6 ps | 18.7 ps | 69.5 to 142.3 ps | 72.0 to 135.2 ps | signed off |
| bdl_stats_sol_moment_transform | both | 27,676 | 332.6 ps | 65.9 ps | 1214.2 ps | 15.3 ps | 102.9 to 213.8 ps | 106.6 to 190.7 ps | signed off |
| bdl_stats_sol_moment_products, CROSS = 0 | both | 17,695 | 515.8 ps | 41.3 ps | 1310.9 ps | 16.3 ps | 65.6 to 136.5 ps | 71.9 to 133.4 ps | signed off |
| bdl_stats_sol_moment_products, CROSS = 1 | both | 18,228 | 444.2 ps | 51.6 ps | 1358.8 ps | 11.2 ps | 68.7 to 147.4 ps | 73.8 to 138.9 ps | signed off |
| bdl_stats_sol_moment_ring | both | 12,216 | 469.5 ps | 35.4 ps | 1028.1 ps | 10.8 ps | 91.3 to 192.9 ps | 101.3 to 191.2 ps | signed off |
| bdl_loop_eval | both | 29,876 | 558.0 ps | 36.9 ps | 1094.3 ps | 12.6 ps | 119.8 to 234.0 ps | 125.2 to 222.8 ps | signed off |
| bdl_loop_integrator | both | 14,419 | 566.9 ps | 33.1 ps | 742.1 ps | 14.7 ps | 88.2 to 188.6 ps | 90.8 to 176.2 ps | signed off |
| bdl_loop_seq | both | 1,956 | 416.1 ps | 40.9 ps | 679.7 ps | 18.8 ps | 58.7 to 131.0 ps | 59.2 to 125.5 ps | signed off |
| bdl_loop_skew | corrector | 7,741 | 664.0 ps | 36.4 ps | 1156.2 ps | 16.2 ps | 70.0 to 149.0 ps | 75.5 to 145.1 ps | signed off |
| bdl_loop_skew | trim-only | 7,726 | 702.9 ps | 44.8 ps | 1170.6 ps | 11.1 ps | 67.9 to 149.4 ps | 71.9 to 143.6 ps | signed off |
| bdl_loop_solver_engines (TEST_AT 3, 30 % core) | both | 35,836 | 70.6 ps | 23.1 ps | 509.6 ps | 13.6 ps | 100.1 to 198.8 ps | 106.8 to 192.3 ps | signed off |
| bdl_loop_solver_moments (30 % core) | both | 39,104 | 208.4 ps | 19.8 ps | 917.4 ps | 16.4 ps | 126.0 to 252.4 ps | 137.3 to 243.5 ps | signed off |
| bdl_loop_solver_vector | both | 9,294 | 249.4 ps | 81.8 ps | 558.4 ps | 23.5 ps | 61.1 to 129.1 ps | 67.8 to 128.7 ps | signed off |
| bdl_loop_solver_control (20 % core) | corrector | 1,824 | 538.9 ps | 35.5 ps | 723.8 ps | 16.3 ps | 66.3 to 152.6 ps | 67.8 to 147.2 ps | signed off |
| bdl_loop_solver_control (20 % core) | trim-only | 1,838 | 614.2 ps | 33.0 ps | 762.9 ps | 14.3 ps | 66.2 to 155.6 ps | 71.5 to 153.3 ps | signed off |
| bdl_loop_solver_inband (30 % core) | both | 14,416 | 146.5 ps | 48.4 ps | 581.1 ps | 19.6 ps | 40.0 to 82.8 ps | 42.4 to 80.0 ps | signed off |
| bdl_loop_solver_gradient | both | 18,900 | 309.5 ps | 48.6 ps | 782.7 ps | 19.0 ps | 89.7 to 180.1 ps | 95.0 to 177.4 ps | signed off |
| bdl_loop_solver_results (30 % core) | both | 11,499 | 68.4 ps | 30.5 ps | 556.0 ps | 12.5 ps | 85.7 to 191.2 ps | 88.2 to 170.6 ps | signed off |
| bdl_loop_solver_lane_steps | both | 20,707 | 773.8 ps | 36.5 ps | 1193.7 ps | 16.9 ps | 99.6 to 197.1 ps | 100.7 to 186.2 ps | signed off |
| bdl_loop_solver_wanted (30 % core) | both | 29,565 | 92.2 ps | 36.4 ps | 463.5 ps | 10.5 ps | 118.7 to 253.0 ps | 129.6 to 234.9 ps | signed off |
| bdl_loop_join (3 % core) | both | 939 | | | | | | | not finished, see below |
| bdl_trim_lane | both | 2,329 | 290.3 ps | 45.3 ps | 620.4 ps | 17.2 ps | 57.8 to 124.6 ps | 59.0 to 122.5 ps | signed off |
| bdl_trim_control (20 % core) | corrector | 11,636 | 420.9 ps | 49.1 ps | 709.5 ps | 6.9 ps | 89.7 to 189.8 ps | 100.5 to 185.0 ps | signed off |
| bdl_trim_control (20 % core) | trim-only | 6,129 | 350.5 ps | 48.4 ps | 638.8 ps | 13.0 ps | 58.5 to 134.0 ps | 60.8 to 122.1 ps | signed off |
| bdl_trim_seek (ERR_W 60, SENS_W 56) | trim-only | 37,556 | 375.9 ps | 53.9 ps | 679.6 ps | 16.4 ps | 123.3 to 240.0 ps | 130.3 to 231.3 ps | signed off |

The rows of the new units, of bdl_snap, bdl_loop_solver_vector and
bdl_stats_sol_lane were run on the present RTL and flow, one layout per
target with `SYN_CORES=2` and two to four side by side. The other rows are
from earlier runs whose unit RTL and flow settings have not changed since,
and were not run again. bdl_snap now takes the library's hold buffers
(HB1xp67 to HB4xp67), which the platform keeps on its don't-use list, and
20 um clock sink clusters, and routes with hold met at both corners under
its 60 ps margin. The clock insertion and the reference arrival run from the
least delay at BC to the most at WC.

Four layouts have no result on the present flow, so `make pnr` fails on
them:

- bdl_stats_sol_history in its y and d forms (25 % core, placement density
  0.35, the library's hold buffers) got past io placement, which had failed
  on a 40 % core for the d form's 3,968 pins. The y form was ended in
  detailed routing with 3,349 violations at 80 % of a pass, and both forms
  were started again and had not finished.
- The loop's joins (939 cells, 1,783 ports, nearly every path from a port
  to a port) ran out of pin slots on a 5 % core. On a 3 % core the hold
  repair after the clock tree stopped at the buffer limit (RSZ-0060) with
  828 hold buffers. The flow now gives that unit the library's hold buffers
  and a limit of four buffers an instance, and its run had not finished.
- Trim-only's bdl_regs was ended in detailed routing with 2,511 violations
  at 70 % of a pass, and its run again had not finished. Its row above is
  from the reset SOLVER_CFG before 0x0866_0A0F, one bit of one reset
  constant.

### Gate level

`make gate-reset` and `make gate-test` simulate the netlist that `make synth`
leaves in `SYN_DIR` for one variant (`GATE_VARIANT`, trim-only by default),
and fail if it is missing. `make gate-reset` runs the Icarus bench in
`dv/gate` on the ASAP7 cell models with every flop starting at X. It holds
`rst_n` low for five edges, checks five APB accesses against the register map
and reports, for every output, the edge from which it stayed known.
`make gate-test` builds the testbench of `dv/tb` on the netlist, with each
cell replaced by its Liberty function and without the bound checkers, and runs
one top-level test (`GATE_TEST`, `passthrough` by default) from random initial
state against the transaction model.

| netlist | run | build | peak memory | run time | result |
| --- | --- | --- | --- | --- | --- |
| corrector, 520,894 cells | `make gate-reset GATE_VARIANT=corrector` | 101 s | 5.9 GB | 894 s | every control output (TVALID, TUSER, the DTC port, PREADY, PSLVERR, irq) and TDATA known from the assertion of `rst_n`, before the first edge, through 1100 edges after release, and the five accesses as specified |
| corrector, 520,894 cells | `make gate-test GATE_VARIANT=corrector GATE_JOBS=2` | 34 min (2 jobs) | 8.9 GB | 40 s | `passthrough` passes, 58,187 beats compared with the model |
| trim-only, 333,581 cells, before the APB responses moved to flops | `make gate-reset` | 68 s | 3.6 GB | 600 s | every control output and TDATA known from the assertion of `rst_n` through 1100 edges after release |
| trim-only, 333,581 cells, before the APB responses moved to flops | `make gate-test` | 29 min (3 jobs) | 4.9 GB | 31 s | `passthrough` passes, 58,184 beats compared with the model |

The corrector's `make gate-test` ran on the release 1.0 netlist of the
commit before the commit lead check moved (yosys Liberty mapping 183 s and
5.6 GB, verilation 535 s and 8.9 GB, C++ build 1322 s on 2 jobs). The
trim-only binary also passed `reg_reset_values`, `reg_random`,
`reset_midtraffic`, `snap_immediate` and `trim_events`. No netlist with the
solver has been simulated at gate level.

## Known issues

- The residual-skew target is met by the RTL on seeds 1 to 3 of
  `solver_residual` (9.70 fs rms at worst) and by the model's nine-seed
  study of the reset configuration (8.56 fs at worst). The drift target is
  missed by the RTL on seed 1 of `solver_drift` (16.55 fs rms against
  15 fs, `make test-long`), which reached 12.13 fs before the lane parts
  kept 4 more bits, and met on seeds 2 and 3 (10.86 and 11.53 fs) and by
  every seed of the model study (13.71 fs at worst). Seed 2 of
  `solver_residual` also rose from 8.13 to 9.70 fs. P2_SHIFT = 12 failed the
  tone cases (1970 fs on seed 2) before the band test existed, and has not
  been tried since, so the reset value is 10. The margin of the noise target rests on
  pattern 1, whose det(M_1) is about 2^-10.7 of P0 P2 and 1.2 bits above
  its resolution threshold.
- The residual-skew figures hold for 0.3 LSB rms of thermal noise per
  sub-ADC, 0.173 LSB^2 a sample with quantization, and fall off quickly with
  more. With 1 LSB rms the model ends at 9 to 35 fs rms on three seeds,
  against 10 fs.
- On a -10 dBFS tone at 1.3 GHz over noise (`solver_mixed`, long)
  trim-only ends at 15.96 fs rms after 2^21 cycles, against 10 fs, with
  every pattern solved. The corrector ends at 4.54 fs rms.
- The residual-skew target needs noise that reaches 3.2 GHz, as the
  interface specification states under Calibration mode. Pattern 1's band
  takes input from 2.75 to 3.2 GHz. With noise that stops at 3.1 GHz (flat
  to 200 MHz below) pattern 1 fails its resolution test and falls back
  alone, and with noise that stops at 3.0 GHz its det(M_1) falls under the
  conditioning threshold and every pattern falls back. Its in-band steps start only when the gain gear is
  final, by which time the solved patterns have taken the skew gear down,
  and it keeps most of its injected error. `solver_residual` (seed 1, long)
  ends at 434.65 and 327.35 fs rms in the corrector and 432.00 and 329.92
  fs rms in trim-only at edges of 3.0 and 3.1 GHz, and `solver_drift` at
  434.69 and 327.11 fs rms, against 10 and 15 fs. The model gives 248.38
  to 370.73 fs on seeds 1 to 3 at the 3.0 GHz edge. Pattern 1 sits 1.2 bits above
  its resolution threshold on noise that reaches 3.2 GHz, and at a 3.1 GHz
  edge it is solved on some mismatch draws and not on others.
- Some tones over noise still leave patterns out of the solve. In the model,
  with a -10 dBFS tone over noise of 300 LSB rms, a tone at 150 MHz leaves
  pattern 1 solved but only 0.02 to 0.05 bit above its resolution
  threshold (6.23 to 8.45 fs rms after 400 windows on seeds 1 to 3), tones
  at 1.6 and 2.0 GHz leave pattern 8 short of P2 (104.52 and 89.08 fs), and
  tones at 2.9
  and 3.1 GHz, like strong tones near 3 GHz in general, fail the
  conditioning test and stop the whole solve (171 and 143 fs). A tone at
  2.6 GHz sits 0.12 bit above its conditioning threshold and is solved
  (9.61 fs), while at -9 dBFS over 250 LSB rms it falls back. Before the
  conditioning test, such tones near 3 GHz were solved and walked the skew
  error up to 1,300 to 2,900 fs rms. Only `solver_tone_noise` (1.3 GHz) and
  `solver_mixed` run a tone over noise in RTL.
- The residual-skew figures need a strong input, and the requirements give
  no level. On 192 tones to 3.2 GHz the corrector ends at 30.40 fs rms at
  100 LSB rms and 210.77 fs rms at 30 LSB rms after 2^21 cycles
  (`solver_residual +input=tones +level=100` and `+level=30`, long), against
  10 fs, with every pattern solved. The limit is the information in the
  guard band, not a bias. For 2^21 cycles at the stated converter noise,
  `dv/scripts/oob_bound.py` bounds the skew over all patterns at 8.7 fs rms
  at 100 LSB and 28.9 fs at 30 LSB for an ideal estimator, and at 11.8 and
  39.3 fs for the least-squares fit through G that the statistics form. No
  loop on these statistics reaches 10 fs below about 118 LSB rms, and the
  sign steps with the reset gears need about 330 LSB rms. On ten seeds of
  the model the medians are 29.0, 80.8 and 179.7 fs at 100, 60 and 30 LSB
  rms, 92 % of it in pattern 1. At 30 LSB some draws walk off: seed 2 of the
  model study ends at 2,148.93 fs and 18,126 ppm of gain error, and two
  seeds of ten stay near 600 fs after 2^23 cycles, frozen by the power-spread
  rule. The residual filter note (Input level) gives the bound and the gear
  and moment changes that were tried and not taken.
- With the lane parts rounded by 4 bits, pattern 1's det(M_1) is no longer
  raised by rounding where its band holds one tone or noise stops at
  3.0 GHz, so it falls under its conditioning threshold and every pattern
  falls back, where pattern 1 alone fell back before. The eight-tone set of
  `solver_few_tones` now ends with the skew error unmoved (1,249.15 fs rms)
  and a worst spur of -61.6 dBFS, against 320.37 fs and -67.0 dBFS before,
  and `solver_noise_edge` with the skew unmoved and 2,532.7 ppm rms of gain
  error, against 320.82 fs and 779.8 ppm. Both still pass their checks. The
  conditioning thresholds cannot separate these inputs from strong tones
  near 3 GHz over noise (2^-12.2 to 2^-16.4 of P0 P2), which must stop the
  solve. Restricting the conditioning test to the patterns that pass their
  own tests brought back the old outcomes in the model, but let such tones
  run away to 1,950 to 3,270 fs rms, so it was not taken.
- With one lane's skew past the DTC code range the other lanes end at
  154.95 fs rms (`solver_held_lane`, long). The held part is applied in the
  statistics path, but the pattern transform still couples the held lane to
  the rest. Removing it through the moments was worse in the model.
- Trim-only misses the skew targets, because one DTC step of 50 fs leaves
  14.4 fs rms at best: 15.31, 13.61 and 16.12 fs rms on noise, 28.78 fs under
  drift and 18.4 fs rms on a tone (`skew_converge` trim_only). Converged on
  each tone from the skew limits, the transaction model puts trim-only's
  worst spur at -75.7 dBFS on the 3199.8 MHz tone and -76.4 dBFS on the
  1871.4 MHz tone (`spur_sweep_skew` trim_only, long), against -78 dBFS.
- `spur_sweep_skew` converges on each of its eight tones for 1400 windows, a
  run of about 20 CPU minutes a tone and variant, so it sits in
  `make test-long`. In that form trim-only was run on tones 0 to 2 only, and
  its tones 3 to 7 have not been run in RTL. In CI the spur target with
  skews injected is measured by `solver_tone_fallback` on three tones.
- Trim-only hunts on a tone in the solver modes. Every pattern falls back,
  the in-band errors come from the output, which carries no fine correction,
  and no bracket-and-hold rule runs there (23 code changes in 40 updates in
  `solver_trim_tone`, long). On noise the codes hold (`solver_trim_noise`).
  Computing the in-band statistics of trim-only on its statistics path is
  the candidate fix.
- The output step at a handover is 0.86 LSB in hybrid mode against the
  1 LSB limit (`handover_drift +mode=hybrid`), because a solver step moves a
  lane by up to 14 skew steps in one update.
- In trim-only a sign reversal caused by noise while a lane seeks can leave
  it one code from its best code, and a calibration restart makes every lane
  step once toward its other code and back (30 strobes in `trim_events`),
  each an uncompensated step of about 50 fs. Both concern statistics-only
  mode.
- In statistics-only mode the skew loop waits until the gain gear is final,
  which with the reset gears takes 288 windows. Tests of that mode commit
  the release 1.0 gears.
- When the skew step exceeds 2 TRIM_WIN - Q, lanes near the window hand over
  back and forth on most updates (3728 handovers in `handover_limits`).
  Bounding every lane's change of T per update to 2 TRIM_WIN - Q was tried
  in release 1.0 and not taken, and the solver's steps are neither bounded
  nor checked against TRIM_WIN.
- Statistics-mode gain calibration is biased by tones whose lane alias is
  slow compared with the window. Close to a multiple of fs/16 the mean-spread
  rule freezes the gain loop (`gap_dither_slow_alias`). The probes at 10 and
  20 alias periods per window pass, but the range between them and the
  mean-spread limit has not been swept.
- The cover point of accumulator saturation (`c_acc_saturated`) is missed by
  the CI suite, because saturation needs a window of 2^24 beats. It is
  reached only by `acc_saturation` in `make test-long`, and is listed in
  `dv/known_failures.txt` so that `make coverage` passes.
- The trim checker leaves two cases to the model comparison: a trim-only
  step refused at a code limit (TRIM_LIMIT) and a calibration restart on or
  just after a decision cycle, whose update still lands. Both are checked
  beat by beat against the model (`cover_trim_limits`, `cover_run_saturation`,
  `review_restart_at_decision`, `cover_restart_on_decision`).
- A restart one to three cycles before a decision would recompute c from the
  code in effect before that decision's handover step, and the restart write
  would win over the step. The specification rules this case out, because a
  restart stops the window schedule, and only that rule guards it. The window
  proof likewise assumes that a CANCEL never falls on the stop cycle of a new
  commit, which the timebase rules out.
- The layouts rest on two assumptions at chip level that no run checks,
  because there is no top-level layout. The chip's clock tree must clock the
  reference flops of all units within 56 ps of each other, or the hold that
  every output keeps after its reference edge no longer covers the receiving
  unit. The maximum delays also do not add up between units. An output may
  settle as late as 70 % of the period after its reference edge, while the
  receiving unit assumes its input by 30 %, so a path between abutting units
  is timed 40 % of the period (889 ps) short. Two consistent splits were
  tried on ten routed layouts. With outputs valid by 30 % and inputs by 30 %
  plus the skew, the outputs of bdl_snap (read data from the RAM macros,
  -405.3 ps), bdl_stats_lane (-320.5 ps) and bdl_timebase (-198.5 ps) miss.
  With 50 % each way, the inputs of bdl_front_lane (-324.3 ps), bdl_regs
  (-275.3 ps) and bdl_stats_sol_correct (-119.0 ps) miss. The combinational
  paths through bdl_regs (APB address and strobes to the commit, snapshot
  and loop strobes), bdl_timebase (SYSREF settings to the counter readback
  and the commit and loop strobes) and bdl_snap (stage-1 realignment, marker
  and count to its status) miss under either split (-787.2, -776.9 and
  -717.9 ps), and some chain across units in one cycle (the APB address
  through bdl_regs into bdl_timebase's loop stop). Only `make synth` of the
  whole design times such paths, without wires. The figures were read from
  the routed layouts with a temporary OpenROAD script, and no make target
  gives them.
- `make pnr` does not sign off. The two forms of bdl_stats_sol_history, the
  loop's joins and trim-only's bdl_regs have no finished layout on the
  present flow (see Place and route), and the layout rows of units that did
  not change were not run again. Every other layout unit, the new ones among
  them, is routed with no DRC violation, setup and hold met at both corners
  and every port on budget.
- Only `make synth` times the shared control that no layout holds
  (`bdl_front`, `bdl_skewfir`, `bdl_stats` with the rotation and bank of the
  solver statistics, and `bdl_top`), and `make synth` of both variants has
  not been run since the lane parts kept 4 more bits and bdl_loop and
  bdl_trim were split (it takes about 3.5 hours). The new modules were
  synthesized alone and laid out. The class sums are laid out only for
  residue 0, not for the fifteen residues of 12 taps.
- bdl_loop synthesized alone keeps +55 ps of setup slack at WC in the
  corrector (238,627 cells) and +97 ps in trim-only (237,924 cells)
  (`make synth SYN_UNIT=bdl_loop SYN_VARIANTS="corrector trim_only"`). In
  both the worst path runs from the `regs_l_apply` port through the decision
  compare of bdl_loop_seq to the front write-enable outputs, under the two
  30 % port budgets. That RTL did not change since an earlier run, in which
  trim-only missed by 21 ps and the corrector kept +136 ps, so the margin
  depends on synthesis. Registering the L_APPLY sums in bdl_loop_seq is the
  candidate fix. The solver's own paths keep +465 ps in the corrector and
  +476 ps in trim-only.
- bdl_timebase, bdl_front_lane and bdl_regs keep less than 15 % of the
  period (333 ps) as setup slack at WC (167.1, 175.7 and 137.1 ps), on paths
  from ports that the SDC budgets at 30 %.
- The out-of-band statistics are large. Synthesized alone, the corrector's
  bdl_stats takes 744,439 cells at +258 ps of setup slack at the slow corner
  (`make synth SYN_UNIT=bdl_stats SYN_VARIANTS=corrector`, second attempt,
  after -180 ps on the first), against the study's estimate of about 245,000
  cells for the lane parts and products alone. The 33-tap regressor is
  about 110,000 cells of it. Neither variant has been synthesized whole with
  the solver, and trim-only's bdl_stats not even alone. The worst paths keep
  less than 15 % of the period.
- The statistics-path front keeps its own copy of the 33-tap taps, which the
  generated `bdl_solver_taps_pkg` also holds.
- The mutant table has no row in the solver's files. No row's line went away
  with the solver or with the split of bdl_trim, so no draw was made and the
  table stays at 30 rows. m29, m30 and m39 moved with their lines into
  `bdl_trim_lane.sv` and `bdl_trim_control.sv`.
- The trim saturates the total of a solver load to 32 bits, but the loop
  saturates it first, so that saturation and its cover point
  (`c_load_saturated`) cannot be reached. The cover point is listed in
  `dv/known_failures.txt`, and the redundant saturation is still in the RTL.
- The ratios quoted for FRZ_GUARD (about 31 on a tone at 3.55 GHz, 2.2 at
  3.25 GHz, at most 0.011 from mismatch images) were read from the
  transaction model with a temporary print, and no make target gives them.
  The threshold was not swept.
- The gate-level runs are of release 1.0 netlists, from before the solver.
  The corrector netlist passed `make gate-reset` and `make gate-test`, and
  the trim-only netlist of the present release 1.0 RTL has not been
  simulated at gate level.
- `make ci` misses the target of half an hour (94 minutes on a busy 8-core
  machine, 48 minutes in the CI run of the previous release),
  mostly for the larger testbench builds and the convergence runs that the
  hybrid reset gears need (`solver_tone_fallback` on trim-only takes about
  12 minutes).
- `make test-long` holds the runs over a minute or two (2^21-cycle noise
  runs and soaks, extra seeds) and is not part of CI. The handover cover task
  of the formal proofs is not part of `make formal`.

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | RTL, one module per file, with `bdl_corrector.f` and `bdl_trim_only.f`; `rtl/sim/` holds the simulation model of the RAM macro |
| `dv/tb/` | Verilator harness, sub-ADC and DTC models, top-level tests |
| `dv/model/` | transaction model of the engine |
| `dv/checkers/` | bound SVA checkers |
| `dv/unit/` | unit testbenches |
| `dv/formal/` | SymbiYosys proofs |
| `dv/mutants/` | mutant table, runner and equivalence proofs |
| `dv/scripts/` | test runner, spectrum checks, residual filter taps |
| `doc/` | specification, design review, test plan, residual filter study |
| `syn/` | synthesis and layout configuration and constraints |
| `sw/` | register header |
