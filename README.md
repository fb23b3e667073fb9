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
- 64-bit sample timebase with SYSREF capture, one-shot and continuous
  realignment, and timestamp markers in TUSER.
- Shadowed coefficients and configuration with dirty bits, committed
  atomically at a programmed sample index across all sixteen lanes, with DTC
  strobes ahead of the landing by the programmed apply latency.
- APB4 register file with sticky status, interrupt, counters and read-back,
  and a C header in `sw/bdl_regs.h`.

The specification of the ports and registers is `doc/interface.rst`, and the
design review is `doc/design_review.rst`.

## Running

```
make ci
```

runs lint, elaboration and the test suite, and is what `.ci/run` calls on a
clean clone. The tools are Verilator 5.052, slang, Yosys with `read_slang`,
g++ and Python 3 with NumPy.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both variants |
| `make elab` | Yosys elaboration of both variants, failing on any latch, logic loop, undriven or multiply driven net |
| `make test` | builds both testbenches and runs the CI suite against the C++ model |
| `make test-long` | the long runs (2^24-beat accumulator saturation, 2^21-cycle soaks) |
| `make model-test` | self-test of the transaction model |
| `make unit-stats`, `unit-loop`, `unit-timebase`, `unit-skewfir` | unit testbenches |
| `make synth` | ASAP7 synthesis and slow-corner timing (outside CI) |

## Measured results

All figures below were measured by `make test` (test name in parentheses) on
the present RTL, both variants unless a variant is named.

| figure | measured | target |
| --- | --- | --- |
| latency, after every reset and SYSREF realignment (`passthrough`) | 16 cycles corrector, 6 cycles trim-only | exactly 16 and 6 |
| zero coefficients (`passthrough`) | output equals code x 16, bit-exact on every beat | exact passthrough |
| offset and gain acquisition from +-20 LSB and +-2 %, lane 0 at +2 % and lane 9 at -2 % (`cal_converge`) | offset within bound after 36 windows, gain after 40 | |
| residual after convergence (`cal_converge`) | 0.022 LSB rms offset, 7.4 ppm rms gain | |
| worst interleaving spur, 8 tones at -1 dBFS from 100 MHz to 3.2 GHz, offset and gain mismatch (`spur_sweep`) | -100.2 dBFS corrector, -94.4 dBFS trim-only, every spur within its analytic bound | -78 dBFS |
| false gain pattern, tones not coherent with the windows (`gap_dither`, `gap_dither_alias_10`, `gap_dither_alias_20`) | 63 ppm, 34 ppm, 34 ppm | |

The acquisition and spur runs use windows of 4096 beats, start exponents of
18 (offset) and 24 (gain) and a gear step every 6 windows. Every top-level test
compares TDATA, TUSER, TVALID, the DTC port and every APB response with the
transaction model, cycle by cycle.

The residual-skew, drift and handover targets are not measured, because the
skew loop and the automatic handover are not built yet.

## Known issues

- The skew loop (statistics and out-of-band modes), the out-of-band
  statistics with their residual filter, the automatic trim handover and the
  trim-only bracket-and-hold rule are not built. SKEW_EN and the skew and trim
  configuration registers are stored and committed but have no effect, and the
  total skew of a lane changes only by commits.
- The snapshot buffer is not built. Its registers are not mapped.
- Coverage, formal proofs and mutation testing are not set up yet.
- bdl_stats synthesizes to about 128,000 ASAP7 cells on its own, against a
  budget of about 100,000 with the out-of-band statistics included. This was
  measured by a unit synthesis outside `make synth`.
- `dtc_update` and `dtc_code` are driven from flops through a few gates rather
  than straight from output registers.
- Statistics-mode gain calibration is biased by tones whose lane alias is
  slow compared with the window. Close to a multiple of fs/16 the mean-spread
  rule freezes the gain loop (`gap_dither_slow_alias`). The probes at 10 and 20
  alias periods per window pass, but the range in between the probes and the
  mean-spread limit has not been swept.
- A 2^21-cycle run takes 60 to 70 s in the testbench, so the longest runs sit
  in `make test-long`, which is not part of CI.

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
