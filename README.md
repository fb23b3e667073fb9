# Badalona-TIADC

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
                  | sideband       (pending/       c*d per lane     stats tap   |
                  | events         active)         (corrector only)     |       |
                  |    ^   |           ^                ^               v       |
                  |    |   |           |                |            stats      |
                  |    |   |           +---- loop ------+--- trim   (windowed   |  dtc_code[16x7]
                  |    |   +--- fire --> (sequencer,       (q, c,    sums)      |  dtc_update[16]
                  |    |                  offset and        DTC  -------------->|
                  |    +--- regs <------  gain loops)      strobes)             |
 APB4 <---------->|       (shadows, commit, status, read-back)                  |--> irq
                  +------------------------------------------------------------+
```

## Features

- Two variants from one source (`TRIM_ONLY` parameter): the corrector with a
  latency of 16 cycles and trim-only with 6, both fixed after every reset and
  SYSREF realignment.
- Per-lane offset (1/16 LSB) and gain (16-bit, +-3.125 %) correction with
  rounding, saturation and overrange propagation.
- First-order Farrow skew correction in the corrector: a 15-tap antisymmetric
  differentiator across beat boundaries and a per-lane 16-bit coefficient.
- Windowed, double-buffered 56-bit saturating statistics per lane: sum, power,
  adjacent-lane mean-square difference, skew sensitivity and overrange count.
- Sign-LMS offset and gain loops referenced to lane 0, with step gears, leak,
  midrange re-centering of gain, saturating integrators and seven
  qualification rules, on a window schedule with a pseudo-random gap.
- A statistics-mode skew loop in the corrector on the adjacent-lane
  mean-square difference, with midrange re-centering of the total skews, and
  automatic hitless handovers of whole DTC steps from the digital coefficient
  to the DTC, strobed ahead of the landing by the apply latency.
- 64-bit sample timebase with SYSREF capture, one-shot and continuous
  realignment, and timestamp markers in TUSER.
- Shadowed coefficients and configuration with dirty bits, committed
  atomically at a programmed sample index across all sixteen lanes, with DTC
  strobes ahead of the landing by the programmed apply latency.
- APB4 register file with sticky status, interrupt, counters and read-back,
  and a C header in `sw/bdl_regs.h`.

The specification of the ports and registers is `doc/interface.rst`, the
design review is `doc/design_review.rst` and the test plan is
`doc/test_plan.rst`.

## Running

```
make ci
```

runs lint, elaboration, the test suite and the formal proofs, and is what
`.ci/run` calls on a clean clone. The tools are Verilator 5.052,
slang, Yosys with `read_slang`, SymbiYosys with bitwuzla and yices, eqy, g++
and Python 3 with NumPy.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both variants |
| `make elab` | Yosys elaboration of both variants, failing on any latch, logic loop, undriven or multiply driven net |
| `make test` | builds both testbenches and runs the CI suite against the C++ model |
| `make test-long` | the long runs (2^24-beat accumulator saturation, 2^21-cycle soaks) |
| `make model-test` | self-test of the transaction model |
| `make unit-stats`, `unit-loop`, `unit-timebase`, `unit-skewfir` | unit testbenches |
| `make formal` | SymbiYosys proofs that every commit lands on its sample in all lanes |
| `make mutants` | the mutant table in `dv/mutants`, each fault planted in a copy and run against its test |
| `make synth` | ASAP7 synthesis of both variants and slow-corner timing (outside CI, about an hour) |
| `make pnr` | unit-by-unit layout from the same config and SDC (outside CI) |

## Measured results

The simulation figures were measured by `make test` (test name in
parentheses), both variants unless a variant is named. Every top-level test
compares TDATA, TUSER, TVALID, the DTC port and every APB response with the
transaction model, cycle by cycle.

| figure | measured | target |
| --- | --- | --- |
| latency, after every reset and SYSREF realignment (`passthrough`) | 16 cycles corrector, 6 cycles trim-only | exactly 16 and 6 |
| zero coefficients (`passthrough`) | output equals code x 16 on every beat | exact passthrough |
| offset and gain acquisition from +-20 LSB and +-2 %, lane 0 at +2 % and lane 9 at -2 % (`cal_converge`) | within bound after 36 (offset) and 40 (gain) windows | |
| residual after convergence (`cal_converge`) | 0.022 LSB rms offset, 7.4 ppm rms gain | |
| worst interleaving spur, offset and gain mismatch, 8 tones at -1 dBFS from 100 MHz to 3.2 GHz (`spur_sweep`) | -100.2 dBFS corrector, -94.4 dBFS trim-only | -78 dBFS |
| worst spur with offsets, gains and skews (+-2 ps) at their limits, corrector (`spur_sweep_skew`) | -77.6 dBFS at 3550 MHz, 2 spurs above -78 dBFS, every spur within its analytic bound | -78 dBFS |
| residual skew after acquisition from +-2 ps on a -1 dBFS tone, statistics mode, corrector (`skew_converge`, `spur_sweep_skew`) | 13.0 fs rms after 600 windows, 10.4 fs rms in the spur run | 10 fs rms (on noise, out-of-band mode) |
| output step at a trim handover, 3.2 GHz tone under drift (`handover_drift`, `handover_lapply127`) | 0.37 LSB worst over 22 handovers, 0.41 LSB over 15 with L_apply = 127 | under 1 LSB |
| false gain pattern, tones not coherent with the windows (`gap_dither`, `gap_dither_alias_10`, `gap_dither_alias_20`) | 63 ppm, 34 ppm, 34 ppm | |

The acquisition and spur runs use windows of 4096 beats, start exponents of
18 (offset) and 24 (gain) and a gear step every 6 windows. The skew runs use
skew exponents 24 to 12 with a gear step every 40 windows. The handover runs
drift at 16 fs per 2^16 cycles to get handovers in a short run, and the long
suite repeats `handover_drift` at the specified 1 fs per 2^16 cycles (37
handovers, 0.37 LSB worst step).

`make formal` proves, unboundedly by k-induction at the shipped sizes, that
every commit fires once on its cycle, lands on lanes f to 15 of cycle n and
lanes 0 to f-1 of cycle n+1 exactly once each, strobes the DTCs L_apply cycles
ahead, and never fires after a cancel or a realignment up to its firing cycle.
`make mutants` runs the 29 active rows of the mutant table (deliberate test
bugs, each planted in a copy): 25 are killed, one (m01) is proved equivalent
with eqy, two (m11, m13) are waived with their reasons in the table, and m30
survives, so the target fails and is not yet part of `make ci`.

`make synth` (ASAP7, 2,222 ps, slow corner after synthesis, data pins only)
measured the following before the overrange-count change in bdl_stats:

| unit | corrector cells | corrector slack | trim-only cells | trim-only slack |
| --- | --- | --- | --- | --- |
| bdl_skewfir | 173,093 | 537 ps | | |
| bdl_stats | 142,672 | 173 ps | 142,928 | -244 ps |
| bdl_front | 42,388 | 685 ps | 42,388 | 685 ps |
| bdl_loop | 38,774 | 518 ps | 38,668 | 231 ps |
| bdl_trim | 25,106 | 1003 ps | 25,204 | 1025 ps |
| bdl_regs | 16,182 | 432 ps | 15,843 | 475 ps |
| bdl_timebase | 4,890 | 596 ps | 4,890 | 314 ps |
| bdl_egress | 2,218 | 1901 ps | 2,218 | 1901 ps |
| total | 445,328 | 173 ps | 272,145 | -244 ps |

`make pnr` has routed bdl_egress alone: 789 ps setup and 17 ps hold slack at
the slow corner, 1206 ps and 51 ps at the fast corner, every net routed and no
router DRC violation.

## Known issues

- The out-of-band statistics, their residual filter and out-of-band mode are
  not built, so the residual-skew target (10 fs rms within 2^21 cycles on
  band-limited noise) and the drift target (under 15 fs) are not measured.
  OOB_MODE has no effect.
- `skew_converge` fails its 10 fs target on seed 1 (13.0 fs rms after 600
  windows in statistics mode on a tone, 9.5 fs on seed 3). Only lanes at a
  bend of the residual profile see an MSD error, so the last picoseconds come
  off slowly at the final step.
- With skews at their limits, 2 spurs exceed -78 dBFS (worst -77.6 dBFS,
  `spur_sweep_skew`).
- The skew loop waits until the gain gear is final, so from reset defaults it
  starts only after about 96 windows.
- When the skew step exceeds 2 TRIM_WIN - Q, lanes near the window hand over
  back and forth on most updates (2939 handovers in `handover_limits`).
- Trim-only has no skew loop yet (the running-sum error and the
  bracket-and-hold rule are specified but not built), so its skew is
  corrected only by committed DTC codes.
- The snapshot buffer is not built. Its registers are not mapped.
- Coverage is not set up.
- The design is far larger than planned: 445,000 cells in the corrector,
  with bdl_skewfir at 173,000 and bdl_stats at 143,000. bdl_front and
  bdl_skewfir have no reduced size for layout, so `make pnr` reports them as
  not laid out and fails. Only bdl_egress has been routed.
- Trim-only failed timing after synthesis by 244 ps in bdl_stats, on the
  high-fanout window-load net into the 25-bit overrange counters. The counter
  now selects the load after its increment, which has not been re-measured,
  and no timing after placement exists for the full design. No gate-level
  simulation has been run.
- The SDC gives a two-cycle path from the APB request signals (not PENABLE)
  to PRDATA, PREADY and PSLVERR, with its reason in the file.
- `make mutants` fails and is kept out of `make ci`: m30 (the reset value of
  the fraction of each lane's skew coefficient) survives even
  `mutants_skew_fraction`, which runs the skew loop with sub-LSB steps and a
  leak. The fraction offset is common to all lanes after reset, and we have
  not found the path that clears it, so a test or an equivalence proof is
  still owed. m11 and m13 are waived by argument, not by proof, and m05 left
  the table because its line is gone, so 29 rows are active until a further
  draw.
- `dtc_update` and `dtc_code` are driven from flops through a few gates rather
  than straight from output registers.
- Statistics-mode gain calibration is biased by tones whose lane alias is
  slow compared with the window. Close to a multiple of fs/16 the mean-spread
  rule freezes the gain loop (`gap_dither_slow_alias`). The probes at 10 and 20
  alias periods per window pass, but the range between them and the
  mean-spread limit has not been swept.
- The 2^24-beat accumulator saturation run and the 2^21-cycle soaks take
  minutes, so they sit in `make test-long`, which is not part of CI.

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | RTL, one module per file, with `bdl_corrector.f` and `bdl_trim_only.f` |
| `dv/tb/` | Verilator harness, sub-ADC and DTC models, top-level tests |
| `dv/model/` | transaction model of the engine |
| `dv/checkers/` | bound SVA checkers |
| `dv/unit/` | unit testbenches |
| `dv/scripts/` | test runner and spectrum checks |
| `doc/` | specification and design review |
| `syn/` | synthesis configuration and constraints |
| `sw/` | register header |
