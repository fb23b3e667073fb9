Residual filter and out-of-band solver
======================================

The out-of-band solver takes the gain and skew errors of the corrector from
the band between 3.2 GHz and Nyquist, where a band-limited input leaves only
mismatch images and converter noise. It works on lane patterns instead of
lanes. For each pattern m = 1 to 8 it forms the gradient of one residual
energy and the moments that make up its Hessian, and takes one sign step per
real degree of freedom in the direction of the Newton step. This note
records the filter, the statistics and the solver as the transaction model
implements them, and what the model measured with them.

The shipped RTL does not contain the solver. It still has the earlier
41-tap residual filter and the lane-wise out-of-band mode described in the
interface specification, and it keeps them until the solver is built in
RTL. In the model the solver is selected only by the study driver
(``dv/model/oob_study.cpp``) through ``Model::set_solver``. No register
reaches it, so the model that the Verilator tests compare with the RTL is
unchanged.

The residual filter
-------------------

The residual is u = G * y, and the energy that the loops descend is the sum
of u^2 over a set of instants J. G is a Kaiser low-pass modulated to Nyquist
by (-1)^i, with 193 taps (96 either side), a stopband target of 60 dB below
3.2 GHz and a gain of 2^16 at Nyquist. H = G * G is the filter that the
gradient carries, and its response is G(f)^2, the power gain of G, so H is
never negative. ``dv/scripts/solver_taps.py`` writes the taps into
``dv/model/model_solver_taps.h`` together with the fixed-point twiddles of
the 16-point transform.

G is evaluated only at the instants used, as a full-rate convolution, and no
stage is decimated before the products. A decimated moving sum would fold
the bands around multiples of fs/R onto the guard band, and nothing after it
could remove them. There is therefore no aliasing term, and the leakage of
the signal band is the stopband of H.

The study driver checks the budget on the taps that the model uses
(``make model-study MODEL_STUDY_ARGS="--filter"``, which fails when the budget
is missed), and ``python3 dv/scripts/solver_taps.py --report`` prints the same
response from the generator:

.. list-table::
   :header-rows: 1

   * - frequency (GHz)
     - 0.5
     - 1.0
     - 2.0
     - 2.8
     - 3.0
     - 3.1
     - 3.2
     - 3.25
     - 3.3
     - 3.35 to 3.6
   * - H (dB)
     - -82.0
     - -80.9
     - -79.3
     - -80.0
     - -71.8
     - -69.9
     - -60.3
     - -11.5
     - -1.2
     - 0.0

The worst H below 3.2 GHz is -59.8 dB against the budget of -55 dB. Weighted
by the test noise (flat to 3.0 GHz, falling to 3.2 GHz) the leakage is
-81.8 dB. The passband is 3 dB down at 3.284 GHz, so pattern m sees its
images from the input band between 3.284 and 3.92 GHz less m x 450 MHz.

Statistics
----------

Let u_k be the part of u that comes from lane k's samples and v_k the same
filter applied to lane k's derivative estimates d. The sum of u_k over the
lanes is u, and the sum over J of u u_k is the exact gradient of the energy
with respect to lane k's gain, whatever J is. The statistics are taken in
this form:

* B_k is the sum over J of u u_k and C_k the sum of u v_k, for every lane
  of every instant, so no instant uses a subset of the lanes.
* J holds two instants in every beat of the window, at lanes p and p + 8,
  and p turns by one lane every beat. Every phase of the beat is then
  weighted equally, because an uneven weighting leaves a lane-dependent bias
  from the signal band's leakage through G.
* The instants start 9 beats after the window's first beat and stop at
  least 9 beats before its last, so G never reaches a beat measured with
  other coefficients. Their count N is a multiple of 256 (7936 in a window
  of 4096 beats).
* The sums of (-1)^j u, (-1)^j u_k and (-1)^j v_k are kept as well. The
  loop uses N B_k - (sum (-1)^j u)(sum (-1)^j u_k), which is N times the
  gradient of the energy of u without its Nyquist component, and likewise
  for C. A lane offset pattern m = 8 is a tone at Nyquist that G passes, and
  on noise the offset loop leaves more of it than the converter noise puts
  into the guard band. Without this term the tone biases the gain of
  pattern 8 through the lane means in u_k and adds to the noise of every
  sum.
* Every sixteenth instant the moments are taken: Z_m and W_m are the 16-point
  transforms of the u_k and v_k across lanes, and the window sums
  ``P0 = sum |Z_m|^2``, ``P1 = sum Z_m conj(W_m)`` and ``P2 = sum |W_m|^2``
  are kept per pattern.

In trim-only the statistics path forms d from the front output with the
skew filter's differentiator and applies c_k = T_k - q_k Q to it off the
output path, so it sees exactly what the corrector's statistics see.

The reference statistics take d from the skew filter. The study can give
them a differentiator of their own instead (``--derivative=L``, 2L + 1
taps), which the corrector's statistics apply to the corrected output and
trim-only's to the front output. We recommend the 33-tap one, for the
reason given under "The skew regressor and the moment phases" below.
The reference takes the moments on instant i when (i >> 4) mod 16 equals
i mod 16, which with two instants a beat samples phases 0 to 7 only. The
study can take instead the instant of each group of 16 whose phase equals
the group's index mod 16 (``--moment-phases``), and we recommend that too.

.. list-table::
   :header-rows: 1

   * - quantity
     - format
   * - u_k, v_k
     - tap sum shifted right by 12, so 4 fraction bits below y and d
   * - B_k, C_k, moment sums
     - 56-bit, saturating, a saturation freezes gain and skew for the window
   * - Nyquist sums
     - sums of up to N values of u_k or v_k, additions only
   * - twiddles
     - 2^14 cos and sin of 2 pi k / 16

Cost
~~~~

One instant costs 193 multiplies for the lane parts of u, 193 for v and 32
for B and C, so two instants a beat cost 836 multiplies a beat. A moment
instant adds two 16-point transforms by constant twiddles and 64 products,
about 16 multiplies a beat averaged over the beats. The whole statistics
path is therefore about 850 multiplies a beat, or about ten times the
squarers and products of today's statistics. One instant a beat (the first
design below) halves that. The lane parts need a history of about 15 beats
of y and d. Cheaper forms of the same statistics are given under "Cost of
the statistics" below.

The solver
----------

At the end of each window the loop runs, for the gain and total skew
integrators of both variants:

* The sixteen corrected B_k and C_k are brought to 24 bits by one common
  shift and transformed across lanes into b_m and c_m (28-bit), with
  X_m = sum x_k exp(-2 pi i m k / 16).
* The moments are averaged across windows. The average is loaded by the
  first window after a clear and then moves by (window - average) >> s,
  where s is the bit length of the number of windows averaged, up to 6, so
  the time constant is 64 windows and the first windows count about
  equally. Windows with an overrange or a saturated sum are left out. A
  calibration restart and a mode change clear it.
* For each pattern the moments are brought to 24 bits by a shift of their
  own, and e_G = P2 b - P1 c and e_T = P0 c - conj(P1) b are formed (56-bit,
  saturating). With this transform convention these are det(M) times the
  Newton step of gain and of the skew excess.
* Each real degree of freedom (real and imaginary part for m = 1 to 7, real
  part for m = 8) takes a step of 2^e of its loop's gear with the sign of
  e_G or e_T. The inverse transform of the signed steps is a sum of
  constant twiddles, shifted right by 14, and the increment of lane 0 is
  subtracted from every lane. The gains take g -= step and the totals
  T += step, followed by the midrange re-centering, the clamps and the trim
  as before. The gears advance on every window in which the loop moved.

A pattern falls back when det(M_m) < (P0 P2) >> 14 or when its P2 is below
the sum of P2 over the patterns shifted right by 12, both on the averaged
moments, and also during the first 8 windows after a clear. In the hybrid
mode a pattern that falls back takes its step from the in-band errors of the
same window, transformed the same way: the variance differences for gain and
the running-sum MSD errors for skew. Its skew step waits until the gain gear
is within 6 bits of final, because the solver's gain gear runs for 288
windows. Patterns solved out of band never wait for the gain gear. The
out-of-band-only mode gives a pattern that fails the tests no step, and the
statistics-only mode is exactly today's statistics mode. The report of the
last window holds the fallback mask of patterns 1 to 8.

An overrange sample in any lane freezes the gain and skew steps of every
lane for that window, because its clipped statistics enter every pattern.
The offset loop is unchanged and freezes lane by lane.

The loop keeps the gain and total skew it wants in 36-bit integrators and
applies them within the coefficient range and the trim's clamp. The
difference, a held correction, is applied to the statistics of the next
window off the output path (y + y g_h 2^-20 - c_h d 2^-22 on the held lane),
so the solver sees the lanes as if every correction had been applied. The
architecture asks instead for the held part to be removed from b_m and c_m
as M_m times its transform. The model has that form too
(``--held-through-moments``), but the moments are known to a few percent
(see the gradient check) while det(M_1) is 0.0013 of P0 P2, so the residue
of the removal is magnified about thirty times along the nearly singular
direction of pattern 1. Neither form passed the held-lane run below.

The solver's datapath is written the way hardware would compute it, with
its widths as named constants in ``dv/model/model_solver.h``, and every
solve is repeated in double precision from the same sums. Signs whose
double-precision value is within 10^-4 of the size of its two terms are not
compared. Of about 12,500 signs compared in a run, none differed in the
target runs on seeds 1 and 2, one on seed 3, and at most 7 in any run below.

The solve needs, per window, four transforms of sixteen values (B, C, and
the two in-band errors), eight 2x2 solves and tests, the Nyquist products
and the inverse transform of the signs. By our estimate this is about 300
products, or about 150 cycles on the two multipliers, so the study kept the
gap at 512 plus 0 to 511 dithered beats. The model does not time the loop,
so this figure is not checked.

Steps and gears
~~~~~~~~~~~~~~~

A sign step per pattern moves each lane by up to about three times the step,
so today's reset gears are far too coarse and too quick for the solver. With
them the corrector ended at 97.8 fs and 5066 ppm (seed 1). The study uses:

.. list-table::
   :header-rows: 1

   * - register
     - value
     - meaning
   * - SKEW_STEP
     - 0x0F16
     - start exponent 22 (34 fs a step), final 15
   * - SKEW_GEAR
     - 32
     - windows per gear
   * - GAIN_STEP
     - 0x0C15
     - start exponent 21 (0.05 % a step), final 12
   * - GAIN_GEAR
     - 32
     - windows per gear

The final skew exponent of 15 is a compromise. An exponent of 12 left
25.65 fs under drift on seed 1 (``--skew-step=0x0C16`` after
``--solver-gears``), and 16 ended acquisition at 9.56 and 11.07 fs on seeds
2 and 3 (``--skew-step=0x1016``). A gain gear of 16 windows broke
acquisition, 751 fs on seed 2 (``--gain-gear=16``), because the gain steps
became too small to follow pattern 1 along its valley.

Gradient check
--------------

``make model-study MODEL_STUDY_ARGS="--seed=1 --solver=hybrid --solver-gears
--check=20 --cycles=110000"`` keeps window 20 (7936 instants), recomputes
the lane parts of u and v in double precision from its y and d, and
compares:

* the finite-difference gradient of the energy, with one lane's gain or
  skew perturbed, against the model's fixed-point B_k and C_k. The worst
  difference is 3.6e-4 of the largest value, from the rounding of u_k.
* the change of (b_m, c_m) for a gain or skew step on one pattern against
  M_m times the step. The worst difference is 3.8 % of the change, from the
  finite window, which is not exactly circulant.
* one full Newton step from the window's own b, c and moments, which leaves
  5.9 % of the gradient.

With the statistics' own differentiator (``--derivative=16`` added) the
three figures are 2.4e-4, 3.8 % and 3.1 %.

Results
-------

The runs use the transaction model on the testbench's sub-ADC, noise and DTC
models, with offsets up to 20 LSB, gains up to 2 % and skews up to 2 ps
(lane 0 at +2 % and +2 ps, lane 6 at -2 % and -2 ps), DTC step errors up to
3 %, 0.3 LSB of thermal noise, and noise at 350 LSB rms flat to 3.0 GHz and
100 dB down from 3.2 GHz. Windows are 4096 beats, and 2^21 cycles hold 430.
The residual is taken against the injected skews, less the applied DTC code
and, in the corrector, the digital coefficient, with the mean over the lanes
removed. The gain error is the rms of the lane gains against their mean.
The drift is 1 fs per 2^16 cycles on every lane in a random direction, for
2^21 cycles after the acquisition, and the worst figure is over residuals
taken every 4 windows. Every command is ``make model-study
MODEL_STUDY_ARGS="..."`` with the arguments given.

.. list-table:: Corrector, hybrid mode, from reset with the solver gears
   :header-rows: 1

   * - arguments
     - residual at 2^21 (fs rms)
     - gain error (ppm rms)
     - first under 10 fs
     - worst under drift (fs rms)
   * - ``--seed=1 --solver=hybrid --solver-gears --drift=1 --drift-cycles=2097152``
     - 5.35
     - 42
     - window 219, cycle 1,066,379
     - 13.25
   * - ``--seed=2`` and the same
     - 8.89
     - 92
     - window 178, cycle 867,195
     - 11.36
   * - ``--seed=3`` and the same
     - 7.04
     - 75
     - window 196, cycle 955,588
     - 11.85
   * - ``--seed=4`` and the same
     - 12.99
     - 961
     - never
     - 13.08
   * - ``--seed=5`` and the same
     - 7.49
     - 109
     - window 193, cycle 941,586
     - 9.90
   * - ``--seed=6`` and the same
     - 9.19
     - 122
     - window 261, cycle 1,272,443
     - 10.61

The targets are 10 fs rms within 2^21 cycles and 15 fs under drift. Seeds 1
to 3, the ones the design was tuned on, meet both with the solver gears.
Seeds 4 to 6 were run afterwards as a check, and seed 4 misses the
residual-skew target at 12.99 fs, almost all of it pattern 1 (12.4 fs at
window 384) with a gain error near 1000 ppm, while every seed meets the
drift target. The cause is the skew regressor, and with the statistics'
own differentiator seed 4 ends at 7.77 fs (see "The skew regressor and the moment phases"). No pattern fell back on noise,
and the gain and skew loops were frozen on 3 to 5 windows, by an overrange
(2 windows on seed 1) or by the power spread.

.. list-table:: Trim-only, same runs with ``--trim-only``
   :header-rows: 1

   * - seed
     - residual at 2^21 (fs rms)
     - worst under drift (fs rms)
     - code changes, windows 215 to 430
   * - 1
     - 13.56
     - 19.57
     - 3
   * - 2
     - 18.78
     - 22.66
     - 5
   * - 3
     - 14.38
     - 19.47
     - 3

Trim-only's statistics see the same signal as the corrector's, and its
residual is the DTC quantization of T (14.4 fs rms for a uniform error). It
misses both targets, as expected. The codes do not hunt, with 3 to 5 changes
in the last 215 windows.

.. list-table:: Other runs, seed 1
   :header-rows: 1

   * - run
     - arguments
     - residual at 2^21 (fs rms)
     - first under 10 fs (window)
   * - -1 dBFS tone, hybrid
     - ``--solver=hybrid --solver-gears --tone=1300036621.1``
     - 3.20
     - 200
   * - same tone, today's statistics mode
     - ``--tone=1300036621.1``
     - 3.94
     - 162
   * - tone at -10 dBFS with noise at 300 LSB rms
     - ``--solver=hybrid --solver-gears --tone=1300036621.1 --tone-dbfs=-10 --tone-and-noise --noise=300``
     - 7.00
     - 204
   * - statistics-only, switched to hybrid on window 100
     - ``--solver=statistics --solver-gears --switch=100 --switch-to=hybrid``
     - 9.66
     - 325
   * - out-of-band-only
     - ``--solver=oob --solver-gears``
     - 7.10
     - 197
   * - hybrid with today's reset gears
     - ``--solver=hybrid``
     - 97.75
     - never
   * - today's statistics mode on noise
     - (no arguments besides ``--seed=1``)
     - 768.72
     - never

On the tone every pattern fell back on every window (mask 0x1FE), and the
loop behaved as statistics mode, a little slower because the fallback skew
waits for the solver's slower gain gear. The tone is the coherent bin next
to 1.3 GHz, as in the testbench's skew convergence test. That test's figure
of 0.9 fs is for its own mismatch draw and run length, and it was not rerun
here. With the tone and the noise together no pattern fell back, and the
overrange of the noise peaks froze 14 windows.

Held lanes
~~~~~~~~~~

Lane 5 at +5.2 ps and lane 6 at -4 ps (``--set-skew=5:5200 --set-skew=6:-4000
--exclude=5``) put lane 5 past the code range after re-centering. Spreads of
+-3 to +-4 ps on lanes 5 and 6 (``--set-skew=5:S --set-skew=6:-S``) hold
nothing. The runs below are on seed 1 unless stated, with ``--solver=hybrid
--solver-gears`` and no drift, and the held run's residual leaves out lane 5.

.. list-table:: Large skew spreads (fs rms)
   :header-rows: 1

   * - run
     - arguments
     - reference
     - ``--derivative=16``
     - ``--moment-phases``
     - both
   * - lane 5 held
     - ``--set-skew=5:5200 --set-skew=6:-4000 --exclude=5``
     - 399.46
     - 166.13
     - 430.18
     - 165.54
   * - same, seed 2
     - ``--seed=2`` and the same
     - 1024.93
     - 167.99
     - 570.34
     - 170.19
   * - same, held part removed through the moments
     - ``--held-through-moments`` and the same
     - 716.82
     - 141.23
     - 626.72
     - 139.71
   * - +-4 ps
     - ``--set-skew=5:4000 --set-skew=6:-4000``
     - 254.07
     - 77.89
     - 114.12
     - 79.23
   * - +-3.5 ps
     - ``--set-skew=5:3500 --set-skew=6:-3500``
     - 39.87
     - 36.83
     - 34.43
     - 35.00
   * - +-3 ps
     - ``--set-skew=5:3000 --set-skew=6:-3000``
     - 7.35
     - 6.77
     - 8.76
     - 7.71

With the reference statistics most of the residual is pattern 1, far along
its valley, with a gain error of 0.5 to 1.2 %. That is the failure of seeds
4 and 8 described under "The skew regressor and the moment phases". With the statistics' own
differentiator pattern 1 is acquired (12 fs of the 77.89 fs at +-4 ps), and
the rest is spread over patterns 2 to 6. All moment phases alone leave the
held-lane runs at 430.18 and 570.34 fs, and together with the 33-tap d they
give the 33-tap d's figures. Spreads up to +-3 ps are acquired
in both forms, and the residual then grows with the part of the lanes'
skew that the DTC cannot take. The DTC covers +-3.2 ps after re-centering,
so at +-4 ps the digital coefficient carries about 0.8 ps on lanes 5 and 6.
That correction passes through the skew filter's differentiator, which is
within 6 % of a delay only, and we think its shape error (up to about 50 fs
at 0.8 ps) is what the loop cannot remove, since the residual counts c as a
delay. We have not tested this with a longer skew filter in the corrector,
because the model's output path must stay as the RTL has it. Large spreads
and the held-lane handling therefore remain unproven.

The skew regressor and the moment phases
----------------------------------------

Two faults of the reference statistics bend pattern 1's Newton estimate
along its valley when its error is large, and together they cause the
failures of seeds 4 and 8. They are described one after the other below,
with the seed-8 trace that found them.

A delay puts j w X(f) into the data, while the reference statistics build
the skew regressor v_k from the skew filter's d, whose response D follows j w
only to within 6 %. Between 2.8 and 3.2 GHz, which is the input band that
pattern 1 maps into the guard band, D / j w rises from 1.00 to 1.057 at
3.0 GHz and falls to 0.943 at 3.2 GHz, so D grows about twice as fast as w
where the input is strong. Pattern 1 tells gain from skew only by the spread
of w over that band, so this shape error moves its Newton estimate far along
the valley. For a large pattern-1 skew the estimate then points the wrong
way, and the sign loops walk out along the valley instead of in.

The second fault is in the choice of the moment instants. With two instants
a beat the reference choice samples phases 0 to 7 only, although the
moments of a pattern are averages over the sixteen phases. We think that
with half the phases the products of the regressors with a pattern's own
images at odd multiples of fs / 16 no longer cancel, so the moments carry a
term in proportion to the error. Taking the moment instant whose phase
equals the index of its group of 16 (mod 16) turns the phase through all
sixteen, keeps the count and costs nothing but the selection.

Open-loop estimate
~~~~~~~~~~~~~~~~~~

A pure pattern-1 skew (amplitude A on lane k times cos(2 pi k / 16), so a
real coefficient of A/2) was injected with the loops off, and the mean
Newton estimate of pattern 1 over windows 21 to 123 was read from the
trace (``--ctrl=0x0C00 --skew=0 --gain=0 --offset=0 --noise-from=20
--cycles=600000 --solver=hybrid --trace=1 --set-pattern=1:A``, with
``--derivative=16`` for the second form). The estimates below are the real
parts of the skew coefficient and the imaginary parts of the gain
coefficient, from the averaged moments.

.. list-table::
   :header-rows: 1

   * - A (fs)
     - coefficient (fs)
     - skew filter's d, skew (fs)
     - gain (ppm)
     - 33-tap d, skew (fs)
     - gain (ppm)
   * - 40
     - 20
     - 12.8
     - +126
     - 22.1
     - -37
   * - 200
     - 100
     - 45.3
     - +989
     - 96.1
     - +83
   * - 1000
     - 500
     - -295.4
     - +15158
     - 114.2
     - +7299

With the skew filter's d the estimate is about half the error at 20 to 100
fs, and at 500 fs it has the wrong sign, with 1.5 % of gain along the
valley. With the 33-tap d it is close to the error up to 100 fs, but at 500
fs it is only 0.23 of the error. The moment phases account for that part.
At A = 1000 fs (a coefficient of 500 fs) the forms give:

.. list-table::
   :header-rows: 1

   * - form
     - arguments added
     - skew, averaged moments (fs)
     - skew, window's moments (fs)
   * - reference
     - (none)
     - -295.4
     - -298.9
   * - all moment phases
     - ``--moment-phases``
     - 289.1
     - 316.5
   * - 33-tap d
     - ``--derivative=16``
     - 114.2
     - 118.9
   * - both
     - ``--derivative=16 --moment-phases``
     - 452.6
     - 513.5
   * - 33-tap d, moments on every instant
     - ``--derivative=16 --moment-every=1``
     - 507.6
     - 521.7

With both changes, or with moments on every instant, the estimate is within
a few percent of the error. The averaged moments lag because their average
starts from the first windows. Both forms at A = 200 fs gave 93.6 and 105.3
fs against 100 fs.

Seed 8
~~~~~~

Seed 8 draws a large pattern 1 (a coefficient of 543 fs, 770 fs rms of the
starting residual). With the reference statistics (``--seed=8
--solver=hybrid --solver-gears --trace=1``) pattern 1 took its skew step
with the wrong sign on every window from 8 to 33. Its skew coefficient grew
to 984 fs and its gain coefficient ran to -5800i ppm, along the valley. The
gain error of about 1 % rms then spread the lane powers past the power-spread
bound (PWR_SPREAD_SHIFT of 3, 12.5 %), which froze gain and skew on 198
windows from window 38 on. The wanted skews passed the trim's range, and a
lane was held on 374 windows from window 56 on. By the time the estimate
turned the gears were fine, and the run ended at 1412.85 fs with 1.7 % of
gain error. The freezes and the held lane follow from the walk along the
valley and do not cause it. The runs below, each adding its arguments to
``--seed=8 --solver=hybrid --solver-gears`` without drift, isolate the
cause. The study's ``--keep-pattern=m`` and ``--drop-pattern=m`` keep or
remove pattern m of the drawn gains and skews.

.. list-table::
   :header-rows: 1

   * - run
     - arguments
     - residual at 2^21 (fs rms)
     - gain error (ppm rms)
     - power-spread freezes
   * - reference
     - (none)
     - 1412.85
     - 17111
     - 198
   * - no gain mismatch
     - ``--gain=0``
     - 618.23
     - 9313
     - 40
   * - pattern 1 alone
     - ``--keep-pattern=1``
     - 1549.28
     - 19066
     - 242
   * - pattern 1 alone, no gain mismatch
     - ``--keep-pattern=1 --gain=0``
     - 534.02
     - 8348
     - 35
   * - pattern 1 removed
     - ``--drop-pattern=1``
     - 5.99
     - 78
     - 2
   * - 32 windows of warm-up
     - ``--warm-up=32``
     - 2013.12
     - 12585
     - 57
   * - 64 windows of warm-up
     - ``--warm-up=64``
     - 1375.28
     - 6020
     - 5
   * - moments on every fourth instant
     - ``--moment-every=4``
     - 692.21
     - 10301
     - 48
   * - out-of-band only
     - ``--solver=oob``
     - 385.35
     - 5860
     - 14
   * - 33-tap d
     - ``--derivative=16``
     - 7.16
     - 80
     - 3
   * - pattern 1 alone, 33-tap d
     - ``--keep-pattern=1 --derivative=16``
     - 7.01
     - 97
     - 1
   * - all moment phases
     - ``--moment-phases``
     - 7.84
     - 178
     - 2

Pattern 1 alone fails and everything but pattern 1 passes, so the other
patterns, the gain mismatch and the held lanes are not needed for the
failure. With no gain mismatch at all the loop still drives 0.9 % of gain
into the lanes, so the power-spread rule is not its cause either. A longer
warm-up does not help, and moments on every fourth instant do not either,
because with two instants a beat they still fall on phases 0 to 7 only.
Either the 33-tap d or all moment phases removes the failure on its own.

Rule
~~~~

We propose two rules for the specification. The second is the one that
the figures support with both arithmetic forms. The first costs nothing but
is shown only alone or with the reference arithmetic (see "Figures with the
changes").

* The moments are taken, within every group of 16 instants (i >> 4 = g),
  on the instant whose phase equals g mod 16, and with moments on every
  e-th instant on those whose phase is congruent to g mod e.
* The statistics form their own derivative of the output they measure,
  d_s = (sum over i = 1 to 16 of a_i (y[n+i] - y[n-i])) >> 15, with the
  taps below, and v_k is G applied to lane k's d_s. The output path keeps
  the skew filter's d.

The taps are a least-squares fit of j w on the relative error up to 3.25 GHz, rounded to
2^-15, and they follow j w within 0.5 % up to 3.2 GHz (``make model-study
MODEL_STUDY_ARGS="--filter --derivative=16"`` prints 0.9971 to 1.0045,
against 0.9433 to 1.0567 for the skew filter's taps).

.. list-table::
   :header-rows: 1

   * - i
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
   * - a_i
     - 32473
     - -15801
     - 10064
     - -7076
     - 5203
     - -3903
     - 2946
     - -2215
   * - i
     - 9
     - 10
     - 11
     - 12
     - 13
     - 14
     - 15
     - 16
   * - a_i
     - 1648
     - -1204
     - 859
     - -591
     - 389
     - -239
     - 130
     - -42

d_s needs the 16 samples after its own, one beat, and the statistics
already wait one beat beyond G's reach, so the instants and the window
timing do not change. In the model the held corrections are applied to y
with the skew filter's d before d_s is formed from it. The taps have 69
signed digits, so d_s costs 16 pre-adders and 68 adders a sample, about
1,350 adders a beat of about 20 bits, or 256 multiplies a beat with
multipliers. By the cell estimate under "Cost of the statistics" that is
about 68,000 cells, on top of the 177,000 of the recommended statistics.
Giving the skew filter itself these taps would serve both paths with one
differentiator, but it changes the corrector and was not modelled.

With 25 taps (``--derivative=12``, within 1.5 %) seed 8 still ended at
29.55 fs, and 41 taps (``--derivative=20``, within 0.15 %) did no better
than 33 over the nine seeds. The 33-tap d_s also shows pattern 1's true
conditioning. det(M_1) falls from 0.0013 to 0.0006 of P0 P2 (last report
line of the scatter run below), which lies between the guard-band bound's
values from 3.2 and 3.3 GHz (0.0011 and 0.00055), so the skew filter's
shape had made pattern 1 look better separated than the data allow.

.. list-table:: Per-window scatter with the loops off, fs rms over the lanes
   :header-rows: 1

   * - d
     - m = 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
   * - skew filter's
     - 44.0
     - 10.8
     - 30.6
     - 12.5
     - 24.5
     - 15.5
     - 19.6
     - 13.8
   * - 33 taps
     - 68.8
     - 16.3
     - 18.5
     - 17.5
     - 17.5
     - 18.0
     - 18.5
     - 13.8

The scatter runs are those of "Per-window scatter" below, with
``--derivative=16`` for the second row. Pattern 1 scatters more, in line
with its conditioning, and patterns 3 and 5 less.

Both changes raise the pattern-1 error that is acquired, but they do not
remove the limit. With every lane's skew replaced by a pure pattern 1 of
amplitude A on seed 8's gains and DTC errors (``--seed=8 --solver=hybrid
--solver-gears --set-pattern=1:A``, no drift) the runs ended as below.

.. list-table::
   :header-rows: 1

   * - A (fs)
     - starting residual (fs rms)
     - reference (fs rms)
     - ``--derivative=16`` (fs rms)
     - ``--moment-phases`` (fs rms)
     - both (fs rms)
   * - 1000
     - 707
     - 567.75
     - 7.85
     - 6.92
     - 7.62
   * - 1500
     - 1061
     - 2692.96
     - 522.80
     - 8.40
     - 8.25
   * - 2000
     - 1414
     - 3044.32
     - 2117.22
     - 36.09
     - 17.04

Figures with the changes
~~~~~~~~~~~~~~~~~~~~~~~~

Every run adds the arguments below to ``--seed=N --solver=hybrid
--solver-gears --drift=1 --drift-cycles=2097152``, for N = 1 to 9. The
recommended arithmetic is ``--operand-drop=2 --lane-drop=8 --term-guard=4``
(see "Recommended form").

.. list-table:: Residual at 2^21 cycles, seeds 1 to 9 (fs rms)
   :header-rows: 1

   * - form
     - arguments
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
   * - reference
     - (none)
     - 5.35
     - 8.89
     - 7.04
     - 12.99
     - 7.49
     - 9.19
     - 6.07
     - 1412.85
     - 8.25
   * - 33-tap d
     - ``--derivative=16``
     - 5.87
     - 7.56
     - 7.86
     - 7.77
     - 7.77
     - 8.23
     - 8.23
     - 7.16
     - 9.76
   * - 41-tap d
     - ``--derivative=20``
     - 6.97
     - 6.95
     - 6.81
     - 7.10
     - 7.53
     - 7.51
     - 5.65
     - 7.80
     - 6.47
   * - all moment phases
     - ``--moment-phases``
     - 8.14
     - 8.24
     - 6.67
     - 6.96
     - 7.63
     - 9.37
     - 6.80
     - 7.84
     - 6.31
   * - both
     - ``--derivative=16 --moment-phases``
     - 7.57
     - 7.54
     - 7.49
     - 8.69
     - 7.12
     - 7.88
     - 6.54
     - 8.23
     - 8.96
   * - recommended arithmetic, 33-tap d
     - ``--derivative=16`` and the arithmetic
     - 8.82
     - 5.29
     - 5.98
     - 5.57
     - 8.02
     - 7.35
     - 7.89
     - 6.87
     - 6.38
   * - recommended arithmetic, 41-tap d
     - ``--derivative=20`` and the arithmetic
     - 6.95
     - 7.71
     - 6.45
     - 6.11
     - 7.84
     - 5.25
     - 6.29
     - 8.21
     - 7.94
   * - recommended arithmetic, all moment phases
     - ``--moment-phases`` and the arithmetic
     - 8.75
     - 7.67
     - 6.99
     - 6.24
     - 9.16
     - 9.83
     - 6.54
     - 5.92
     - 9.04
   * - recommended arithmetic, both
     - ``--derivative=16 --moment-phases`` and the arithmetic
     - 6.75
     - 4.98
     - 6.08
     - 6.46
     - 8.53
     - 7.96
     - 5.26
     - 11.19
     - 5.64

.. list-table:: Worst under drift, seeds 1 to 9 (fs rms)
   :header-rows: 1

   * - form
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
   * - reference
     - 13.25
     - 11.36
     - 11.85
     - 13.08
     - 9.90
     - 10.61
     - 10.33
     - 1412.60
     - 11.24
   * - 33-tap d
     - 9.49
     - 11.14
     - 12.51
     - 11.80
     - 10.29
     - 9.81
     - 10.99
     - 9.74
     - 13.21
   * - 41-tap d
     - 10.19
     - 11.14
     - 11.24
     - 12.90
     - 10.00
     - 10.04
     - 11.56
     - 10.05
     - 12.47
   * - all moment phases
     - 11.08
     - 11.69
     - 11.40
     - 10.77
     - 9.94
     - 10.36
     - 10.63
     - 11.70
     - 10.68
   * - both
     - 10.12
     - 11.50
     - 11.44
     - 12.30
     - 11.42
     - 10.81
     - 10.69
     - 10.99
     - 10.83
   * - recommended arithmetic, 33-tap d
     - 9.42
     - 11.83
     - 8.80
     - 11.28
     - 9.81
     - 10.46
     - 11.26
     - 9.96
     - 9.87
   * - recommended arithmetic, 41-tap d
     - 9.26
     - 11.92
     - 9.36
     - 11.40
     - 13.91
     - 9.52
     - 10.74
     - 11.71
     - 10.32
   * - recommended arithmetic, all moment phases
     - 11.31
     - 11.83
     - 13.33
     - 11.81
     - 12.52
     - 10.03
     - 11.85
     - 10.70
     - 12.87
   * - recommended arithmetic, both
     - 8.78
     - 10.50
     - 10.69
     - 11.25
     - 12.10
     - 10.75
     - 11.31
     - 13.85
     - 10.19

With the reference arithmetic every seed meets both targets in all four
forms with a change. The 33-tap d passes seed 9 by 0.24 fs only, which we
count as marginal, and the other three keep at least 0.6 fs. With the
recommended arithmetic the 33-tap d and the 41-tap d pass every seed, by
1.18 and 1.79 fs at least, all moment phases pass seed 6 by 0.17 fs only,
and both together miss seed 8 at 11.19 fs. By the rule under "Figures" the
last form misses, although each of its changes passes alone, and we have
not found why. Trim-only with the 33-tap d (``--trim-only
--derivative=16``) ended at 13.56, 14.83 and 14.11 fs on seeds 1 to 3, and
18.65 to 20.16 fs under drift, so it still misses both targets, as its DTC
quantization predicts.

Design history
--------------

The first design had a 129-tap G (passband 3 dB down at 3.326 GHz) and one
instant a beat. It ended at 20.68, 21.35 and 11.48 fs on seeds 1 to 3 and
never reached 10 fs (``python3 dv/scripts/solver_taps.py --half 64``, then
``--seed=N --solver=hybrid --solver-gears --per-beat=1``, and the generator
run again without arguments to restore the taps). Its limit was the noise of
each window's estimate. The skew part of the Newton estimate scatters from
window to window by the amounts below, measured with no mismatch and the
loops off (``--ctrl=0x0C00 --skew=0 --gain=0 --offset=0 --noise-from=20
--cycles=600000 --solver=hybrid --per-beat=N``), in fs rms over the lanes:

.. list-table::
   :header-rows: 1

   * - G, instants a beat
     - m = 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
   * - 129 taps, 1
     - 79.2
     - 20.6
     - 52.7
     - 21.8
     - 46.4
     - 23.0
     - 32.0
     - 25.5
   * - 193 taps, 1
     - 59.4
     - 17.2
     - 43.0
     - 18.8
     - 40.1
     - 21.1
     - 28.2
     - 20.0
   * - 193 taps, 2 (chosen)
     - 44.0
     - 10.8
     - 30.6
     - 12.5
     - 24.5
     - 15.5
     - 19.6
     - 13.8
   * - 193 taps, 4
     - 41.6
     - 10.2
     - 28.6
     - 12.0
     - 22.7
     - 15.0
     - 18.5
     - 13.1

The odd patterns are the noisy ones, and pattern 1 most of all, because its
gain and skew images come from a single band near 3 GHz where j w changes by
only a few percent. det(M_1) is 0.0008 of P0 P2 with the 129-tap G and
0.0013 with the 193-tap G. The 193-tap G with one instant a beat ended at
5.77, 6.46 and 15.51 fs and first reached 10 fs on windows 270, 210 and never
(``--seed=N --solver=hybrid --solver-gears --per-beat=1``). Two instants a
beat, at lanes p and p + 8, take most of what four give, and the second
design uses them.

Pattern 1 is also sensitive to the first windows, while its moments are
still poor. Taking the moments on every fourth instant instead of every
sixteenth (``--moment-every=4``) improved seeds 1, 3, 5 and 6 a little but
left seeds 2 and 4 at 41.26 and 35.27 fs, with pattern 1 stuck along its
valley.

Information bound
-----------------

We bounded the skew accuracy that any unbiased estimator can reach on the
residual-skew input within 2^21 cycles, so that the detectors can be judged
against the data rather than against each other. To first order the output
is

    y[n] = x(n Ts) (1 + g_k) + tau_k x'(n Ts) + noise,   k = n mod 16.

A lane pattern m (profile exp(j 2 pi m k / 16)) moves the input at f to f +
m fs/16, with the gain image G_m X(f) and the skew image j 2 pi f T_m X(f).
G_m and T_m are the DFT coefficients of g_k and tau_k across the lanes. They
are complex for m = 1 to 7 and real for m = 8, and m = 0 is a common gain
and delay. We give the Cramer-Rao bound on T_m with G_m as an unknown
nuisance (the Schur complement of the Fisher matrix). The real and imaginary
parts of T_m have the same bound, quoted per degree of freedom. A pattern 1
to 7 adds twice that figure to the rms over the lanes, and pattern 8 adds it
once. The per-lane figure is taken over all patterns with the mean over the
lanes removed, as in the residual-skew test.

The input is the testbench's white Gaussian noise at 350 LSB rms through its
255-tap filter (pass to 3.0 GHz, stop from 3.2 GHz), with 0.3 LSB rms of
thermal noise, 12-bit rounding and no lane bandwidth. The converter floor is
0.173 LSB^2 per sample. The input density is 59 dB above it in the passband,
30 dB above it at 3.15 GHz and below it from about 3.18 GHz. The bound is
local. It holds once the images are small against the converter floor, which
is the case near convergence.

In-band statistics
~~~~~~~~~~~~~~~~~~

Here the output is a cyclostationary Gaussian process, and the signal is its
own noise. For pattern m the cross-spectrum between f and f' = f + m fs/16
is (G_m + j w T_m) S_x(f) + (G_m - j w' T_m) S_x(f'). Where the spectrum is
flat, this is 2 G_m S_x - j (w' - w) T_m S_x, the same complex number at
every f, so the gain and the skew of a pattern cannot be told apart. They
are separated only where S_x changes at the band edge, and where a pair
wraps around Nyquist so that f' - f becomes m fs/16 - fs. Below 3.0 GHz
patterns 1 and 2 have no wrapped pairs, so in-band statistics cannot
separate them from gain at all. With the gain known, the same data bound the
skew at 168 fs rms per lane.

The edge decides the figure. Between 3.15 and 3.2 GHz the input falls from
30 dB above the converter floor to far below it, so the images there sit on
converter noise much as in the guard band. Counting those bins as in-band
brings the bound down to 11 fs per lane, but that information is out-of-band
information, and it is available only while the images in that slice stay
below the floor.

.. list-table:: In-band bound on T_m, gain unknown, pairs with both bins below the edge
   :header-rows: 1

   * - m
     - edge 3.0 GHz (fs per dof)
     - edge 3.1 GHz (fs per dof)
     - edge 3.2 GHz (fs per dof)
   * - 1
     - not separable
     - 121
     - 5.2
   * - 2
     - not separable
     - 132
     - 1.3
   * - 3
     - 26.9
     - 17.7
     - 0.64
   * - 4
     - 14.1
     - 12.4
     - 0.64
   * - 5
     - 11.3
     - 10.5
     - 0.64
   * - 6
     - 10.1
     - 9.6
     - 0.64
   * - 7
     - 9.5
     - 9.2
     - 0.64
   * - 8
     - 13.2
     - 12.8
     - 0.90
   * - per lane, all patterns (fs rms)
     - not separable
     - 363
     - 11.1
   * - per lane, patterns 3 to 8 (fs rms)
     - 72
     - 56
     - 3.0
   * - per lane, all patterns, gain known (fs rms)
     - 168
     - 154
     - 1.5

Pattern 8 is the only one whose gain and skew images are in quadrature, so
its in-band bound (13 fs) does not depend on the gain.

Guard band
~~~~~~~~~~

Between the passband edge of H and Nyquist the output holds only the images
and the converter floor, while X(f) is seen in the signal band 59 dB above
the floor. Each pattern is then a linear regression Y(f') = (G_m + j w T_m)
X(f) + N(f') over the bins that it maps into the guard band. For the full
guard band these are the input frequencies from 3.2 GHz to 4.0 GHz less m x
450 MHz, taken as magnitudes and cut at 3.2 GHz. With the gain unknown, the
skew information is the power-weighted spread of w over that band, not its
mean. It therefore depends on the width of the band used and hardly on where
the band lies, and it grows with the cube of the width. Patterns 2 to 7 get
the same bound. Pattern 1 does worse because its band runs into the input's
roll-off above 3.0 GHz, and pattern 8 needs no separation.

The conditioning det(M_m)/(P0 P2) is the fraction of the skew information
that is left when the gain is unknown, with M_m the moment matrix of the
pattern's gain and skew regressors over the same bins. For pattern 8 the
unknowns are real and the images are in quadrature, so it is 1.

.. list-table:: Guard-band bound on T_m, gain unknown
   :header-rows: 1

   * - m
     - det(M_m)/(P0 P2), from 3.2 GHz
     - from 3.2 GHz (fs per dof)
     - from 3.3 GHz (fs per dof)
     - from 3.4 GHz (fs per dof)
   * - 1
     - 0.0011
     - 1.02
     - 1.71
     - 3.74
   * - 2
     - 0.0070
     - 0.29
     - 0.43
     - 0.79
   * - 3
     - 0.010
     - 0.28
     - 0.43
     - 0.79
   * - 4
     - 0.016
     - 0.28
     - 0.43
     - 0.79
   * - 5
     - 0.028
     - 0.28
     - 0.43
     - 0.79
   * - 6
     - 0.062
     - 0.28
     - 0.43
     - 0.79
   * - 7
     - 0.21
     - 0.28
     - 0.43
     - 0.79
   * - 8
     - 1
     - 0.39
     - 0.61
     - 1.11
   * - per lane, all patterns (fs rms)
     -
     - 2.5
     - 4.1
     - 8.5

The conditioning of pattern 1 falls to 0.00055 from 3.3 GHz and 0.00019 from
3.4 GHz. In-band statistics below 3.2 GHz and the guard band together give
2.2 fs per lane, so the guard band carries most of the information. The 10
fs target is four times the guard-band bound from 3.2 GHz and only 1.2 times
it from 3.4 GHz, before any loss in H, its leakage or the sign loops.

Running the bound
~~~~~~~~~~~~~~~~~

``python3 dv/scripts/oob_bound.py`` prints both tables and its check in
about 20 seconds on one core, and ``--cutoff-ghz`` adds a common lane
bandwidth. It checks the bounds with 200 records of 16,384 samples,
simulated with exact per-lane delays (up to 30 fs) and gains, thermal noise
and rounding. The in-band estimate is one Fisher-scoring step on the cross-
periodogram, and the guard-band estimate is least squares on the observed
in-band bins over all patterns at once. The measured rms errors came within
0.93 to 1.08 of the bounds, for single patterns and per lane, and no mean
error was more than 1.4 times its sampling spread.

The bound covers gain and skew only. A lane bandwidth mismatch is a further
unknown and can only raise it.

The solver's G is 3 dB down at 3.284 GHz, so its own bound lies between the
first two columns of the guard-band table, between 2.5 and 4.1 fs per lane.
The study's 5.4 to 9.2 fs at 2^21 cycles on five of six seeds are within
about two and a half times of it, the rest being the sign loops' gears and
the moments of pattern 1.


Cost of the statistics
----------------------

The figures above use the reference arithmetic, 193 multiplies for each
lane-part set of an instant. The model also carries cheaper forms of the same
statistics. The study driver selects them (``--signed-digit``,
``--operand-drop``, ``--lane-drop`` and ``--term-guard``), and without these
options the model computes exactly the reference sums.

* Signed-digit taps. A tap written in canonic signed digits is a sum of
  shifted copies of y, so a lane part with t nonzero digits costs t - 1
  adders and no multiply. The reference taps have 630 digits (3.26 a tap),
  and in this form they give exactly the reference sums and figures
  (``--term-guard=12`` adds them term by term, and gave the same output as
  the reference on seed 1).
* Rounded taps. The generator also writes ``kSolverTapSignedDigit``, the
  same G at a gain of 0.8, rounded by taking one digit off one tap at a
  time while the worst H below 3.2 GHz stays under -56 dB and the
  noise-weighted leakage under -78 dB. It has 533 digits. With the stopband
  target alone (written by ``python3 dv/scripts/solver_taps.py
  --digit-leakage 0``, with the generator run again without arguments
  afterwards) the rounding reaches 372 digits at -56.2 dB, but the leakage
  rises from -81.8 to -63.2 dB, and the leaked signal in u is then about
  four times the converter noise there. The budget of -55 dB alone is
  therefore not enough for the solver. Naive rounding of every tap to 2, 3
  or 4 digits gives 374, 509 and 592 digits at -32.2, -44.4 and -58.5 dB,
  with leakages of -38.0, -50.8 and -66.8 dB
  (``python3 dv/scripts/solver_taps.py --report``).
* Narrower operands. y and d are rounded by 2 to 4 bits before G, and the
  final shift is reduced to match, so u keeps its scale. Rounding y to a step
  q adds q^2/12 to the converter floor of 0.173 LSB^2 per sample, which is 3,
  12 and 48 % for 2, 3 and 4 bits, since y has 4 fraction bits.
* Narrower lane parts. The lane parts that enter the products and the
  moments are rounded by a further 8 bits, to whole LSB for u_k. u is summed
  before that rounding, so the rounding is not correlated with u and adds no
  bias. u_k then enters the products with 10 bits and v_k with 12, against
  18 and 20.
* Rounded terms. Each signed-digit term is rounded to a few guard bits below
  the lane part before it is added, and the rounding constants can be summed
  ahead. The adders are then 22 and 24 bits wide with 4 guard bits, against
  30 and 32 for the exact sums. The scatter below sets the number of guard
  bits.
* Fewer instants. One instant a beat (``--per-beat=1``) or two instants on
  every second beat (``--decimation=2``) halve every count. Every phase is
  still weighted equally.

Two structures were counted but not run. In lanes p and p + 8 of an instant
the taps come in mirrored pairs, so the two samples of a pair can be added
before the tap. That saves 12 of the 193 taps, or 38 of the 630 digits, for
12 pre-adders, so about 4 % of the adders. The adjoint form takes B_k as the
sum of y r over lane k's samples, with r = G applied back to u at the
instants, so one r serves B and C. At two instants a beat it needs 386
terms for u, 386 for r and 32 products, against 772 terms and 64 products,
and the moments still need the lane parts. No structure shares terms
between instants, because each pair of a sample and a tap belongs to one
instant only, and a decimated stage is ruled out by its aliasing.

Counts and cells
~~~~~~~~~~~~~~~~

We count, per beat, the adders of the lane parts and the data multiplies of
B, C and the moments (about 16 a beat for the moments). The cell estimate
takes 600 cells for a 16x16 multiplier, scaled by the product of the operand
widths, and 40 cells for a 16-bit adder, scaled by its width. It covers the
lane parts and the products only, not the accumulators, the pipeline
registers or the history of y and d. It assumes that u enters the products
with 16 bits, which the model does not enforce.
``python3 dv/scripts/solver_taps.py --cost`` prints it.

.. list-table::
   :header-rows: 1

   * - form
     - adders a beat
     - multiplies a beat
     - cells (thousands)
   * - reference, multipliers
     - 708
     - 852
     - 541
   * - reference taps in signed digits
     - 2456
     - 80
     - 246
   * - rounded taps, stopband target only
     - 1424
     - 80
     - 160
   * - rounded taps
     - 2068
     - 80
     - 208
   * - rounded taps, operands 2 bits, lane parts 8 bits
     - 2068
     - 80
     - 178
   * - reference taps, operands 2 bits, lane parts 8 bits
     - 2456
     - 80
     - 214
   * - same, operands 3 bits
     - 2456
     - 80
     - 208
   * - same, operands 4 bits
     - 2456
     - 80
     - 202
   * - reference taps, operands 2 bits, lane parts 8 bits, terms 2 guard bits
     - 2456
     - 80
     - 165
   * - same, terms 4 guard bits (recommended)
     - 2456
     - 80
     - 177
   * - one instant a beat, multipliers
     - 354
     - 426
     - 270
   * - one instant a beat, reference taps in signed digits
     - 1228
     - 40
     - 123
   * - one instant a beat, operands 2 bits, lane parts 8 bits, terms 4 guard bits
     - 1228
     - 40
     - 89

Two instants on every second beat cost the same as one instant a beat.

Per-window scatter
~~~~~~~~~~~~~~~~~~

The scatter of the per-window Newton estimate, measured as under "Design
history" with no mismatch and the loops off (``--ctrl=0x0C00 --skew=0
--gain=0 --offset=0 --noise-from=20 --cycles=600000 --solver=hybrid`` and
the arguments below), shows the cost of each form in information without
the loops' path. Figures are fs rms over the lanes.

.. list-table::
   :header-rows: 1

   * - form
     - arguments
     - m = 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
   * - reference
     - (none)
     - 44.0
     - 10.8
     - 30.6
     - 12.5
     - 24.5
     - 15.5
     - 19.6
     - 13.8
   * - rounded taps
     - ``--signed-digit``
     - 44.1
     - 11.2
     - 32.2
     - 12.8
     - 25.5
     - 16.5
     - 19.9
     - 14.0
   * - rounded taps, stopband target only
     - ``--signed-digit``
     - 82.6
     - 21.2
     - 54.8
     - 22.8
     - 51.7
     - 29.1
     - 34.7
     - 23.3
   * - terms rounded, 0 guard bits
     - ``--term-guard=0``
     - 48.0
     - 16.0
     - 40.6
     - 18.2
     - 32.9
     - 22.3
     - 24.8
     - 19.5
   * - 1 guard bit
     - ``--term-guard=1``
     - 46.4
     - 13.9
     - 36.4
     - 15.9
     - 28.7
     - 19.4
     - 22.3
     - 17.3
   * - 2 guard bits
     - ``--term-guard=2``
     - 44.7
     - 11.5
     - 31.9
     - 13.3
     - 25.0
     - 16.6
     - 19.9
     - 14.9
   * - 4 guard bits
     - ``--term-guard=4``
     - 44.4
     - 10.8
     - 30.6
     - 12.6
     - 24.4
     - 15.7
     - 19.5
     - 14.0
   * - lane parts 8 bits
     - ``--lane-drop=8``
     - 36.2
     - 10.7
     - 29.2
     - 12.3
     - 24.2
     - 15.5
     - 19.6
     - 13.8
   * - recommended
     - ``--operand-drop=2 --lane-drop=8 --term-guard=4``
     - 36.5
     - 10.7
     - 29.4
     - 12.4
     - 24.1
     - 15.7
     - 19.5
     - 14.0
   * - one instant a beat
     - ``--per-beat=1``
     - 59.4
     - 17.2
     - 43.0
     - 18.8
     - 40.1
     - 21.1
     - 28.2
     - 20.0
   * - same, recommended arithmetic
     - ``--per-beat=1 --operand-drop=2 --lane-drop=8 --term-guard=4``
     - 50.4
     - 17.1
     - 42.0
     - 18.7
     - 39.2
     - 21.2
     - 28.3
     - 20.0
   * - two instants on every second beat
     - ``--decimation=2``
     - 56.4
     - 13.1
     - 38.8
     - 16.6
     - 29.9
     - 19.7
     - 24.3
     - 17.1

The stopband-only rounding nearly doubles the scatter of every pattern,
which is its leakage. Rounded terms need 4 guard bits to leave the scatter
where it was. Halving the instants raises it by 35 to 64 % with one instant
a beat and by 21 to 33 % with two instants on every second beat.

Two effects hide in this test. With no offset or gain correction y is a
multiple of 16, so rounding y by up to 4 bits changes nothing here, and only
the runs below test the operand width. Rounding the lane parts by 8 bits
lowers pattern 1 to 36 fs because the rounding noise also enters P0 and P2
and raises det(M_1) from 0.0013 to 0.0016 of P0 P2 (``--lane-drop=8``
against no arguments, last report line). That shrinks the estimate along
the valley and is not more information.

Figures
~~~~~~~

Every run adds the arguments below to ``--seed=N --solver=hybrid
--solver-gears --drift=1 --drift-cycles=2097152`` in ``make model-study
MODEL_STUDY_ARGS="..."``. H is the worst below 3.2 GHz, from ``--filter``
(with ``--signed-digit`` for the rounded taps). The targets are 10 fs rms
within 2^21 cycles and 15 fs under drift.

.. list-table:: Corrector, hybrid mode, seeds 1, 2 and 3
   :header-rows: 1

   * - form
     - arguments
     - H (dB)
     - residual at 2^21 (fs rms)
     - worst under drift (fs rms)
   * - reference, or its taps in signed digits
     - (none)
     - -59.8
     - 5.35, 8.89, 7.04
     - 13.25, 11.36, 11.85
   * - rounded taps, stopband target only
     - ``--signed-digit``
     - -56.2
     - 10.34, 264.08, 6.45
     - 16.19, 263.40, 15.88
   * - rounded taps
     - ``--signed-digit``
     - -56.9
     - 8.57, 7.30, 9.95
     - 10.93, 11.50, 12.32
   * - rounded taps, operands 2 bits, lane parts 8 bits
     - ``--signed-digit --operand-drop=2 --lane-drop=8``
     - -56.9
     - 7.48, 7.36, 7.91
     - 15.24, 10.59, 10.78
   * - operands 2 bits, lane parts 8 bits
     - ``--operand-drop=2 --lane-drop=8``
     - -59.8
     - 6.69, 9.24, 7.32
     - 9.53, 11.63, 12.28
   * - operands 3 bits, lane parts 8 bits
     - ``--operand-drop=3 --lane-drop=8``
     - -59.8
     - 7.91, 9.33, 4.76
     - 12.11, 11.11, 11.32
   * - operands 4 bits, lane parts 8 bits
     - ``--operand-drop=4 --lane-drop=8``
     - -59.8
     - 10.39, 8.94, 6.95
     - 11.65, 11.84, 13.75
   * - same as operands 2 bits, terms 2 guard bits
     - ``--operand-drop=2 --lane-drop=8 --term-guard=2``
     - -59.8
     - 7.65, 16.66, 6.93
     - 10.58, 19.75, 12.75
   * - same, terms 4 guard bits (recommended)
     - ``--operand-drop=2 --lane-drop=8 --term-guard=4``
     - -59.8
     - 7.96, 5.30, 6.65
     - 10.69, 11.42, 9.61
   * - one instant a beat
     - ``--per-beat=1``
     - -59.8
     - 5.77, 6.46, 15.51
     - 17.10, 14.58, 15.01
   * - one instant a beat, gears of 48 windows
     - ``--per-beat=1 --skew-gear=48 --gain-gear=48``
     - -59.8
     - 5.48, 11.69, 6.99
     - 16.81, 15.76, 10.62
   * - one instant a beat, final skew exponent 16
     - ``--per-beat=1 --skew-step=0x1016``
     - -59.8
     - 9.26, 11.16, 11.03
     - 17.67, 14.72, 12.92
   * - one instant a beat, recommended arithmetic
     - ``--per-beat=1 --operand-drop=2 --lane-drop=8 --term-guard=4``
     - -59.8
     - 9.40, 9.54, 10.94
     - 12.33, 14.94, 11.69
   * - two instants on every second beat
     - ``--decimation=2``
     - -59.8
     - 9.16, 9.35, 9.50
     - 13.91, 13.16, 13.16
   * - same, operands 2 bits, lane parts 8 bits
     - ``--decimation=2 --operand-drop=2 --lane-drop=8``
     - -59.8
     - 6.59, 7.63, 11.81
     - 14.58, 12.04, 14.54

The stopband-only rounding stalls pattern 1 along its valley on seed 2 (4863
ppm of gain error), as the leakage suggests. The rounded taps with their
leakage target meet both targets on their own, seed 3 by 0.05 fs, but not
together with the narrower operands (15.24 fs under drift on seed 1).
Rounding y by 4 bits costs the acquisition target on seed 1. One instant a
beat misses in every tuning that we tried, and two instants on every second
beat meet the targets with the reference arithmetic by 0.5 to 0.8 fs only
and miss them with the narrower operands.

Any change to the arithmetic changes the loops' path, so one run per seed
resolves only large differences. On seed 2 with operands 2 bits and lane
parts 8 bits, terms with 2, 3 and 4 guard bits ended at 16.66, 6.66 and
5.30 fs (``--operand-drop=2 --lane-drop=8 --term-guard=N``), and 2 guard
bits with full operands ended at 7.76 fs (``--term-guard=2``). One instant
a beat on seed 3 ended at 15.51 fs with the reference arithmetic and at 9.14
fs with operands 2 bits, lane parts 8 bits and 2 guard bits (``--per-beat=1
--operand-drop=2 --lane-drop=8 --term-guard=2``). We therefore count a miss
on any seed as a miss of the form, and a pass by less than about 1 fs as
marginal.

Recommended form
~~~~~~~~~~~~~~~~

We recommend the reference statistics (193-tap G, two instants a beat) with
the reference taps in signed digits, y and d rounded by 2 bits, the lane
parts rounded by 8 bits before the products and the terms rounded to 4 guard
bits. It needs about 2456 adders of 22 and 24 bits and 80 multiplies a
beat, about 177,000 cells by the estimate above against 541,000 for the
reference. The filter and its budget figure are the reference's. On seeds
1 to 3 it ended at 7.96, 5.30 and 6.65 fs and stayed under 11.42 fs under
drift. It should be built with the statistics' own 33-tap differentiator
of "The skew regressor and the moment phases", which adds about 1,350
adders a beat. With it seeds 1 to 9 ended at 5.29 to 8.82 fs and stayed
under 11.83 fs under drift. The same arithmetic with all moment phases as
well missed seed 8 at 11.19 fs, so we do not recommend that combination
yet. The figures below are without either change.

.. list-table:: Recommended form, further runs
   :header-rows: 1

   * - run
     - residual at 2^21 (fs rms)
     - worst under drift (fs rms)
     - code changes, windows 215 to 430
   * - seed 4
     - 8.99
     - 11.02
     - 2
   * - seed 5
     - 7.21
     - 11.43
     - 0
   * - seed 6
     - 8.53
     - 9.53
     - 4
   * - trim-only, seed 1
     - 12.78
     - 17.99
     - 2
   * - trim-only, seed 2
     - 17.64
     - 24.60
     - 6
   * - trim-only, seed 3
     - 13.71
     - 19.00
     - 3

The trim-only runs add ``--trim-only``. Seed 4 meets the target here, where
the reference missed it at 12.99 fs, which we put down to the scatter above
and not to the arithmetic. The same form without rounded terms
(``--operand-drop=2 --lane-drop=8``) missed on seed 4 at 12.51 fs and gave
8.56 and 6.90 fs on seeds 5 and 6. Trim-only misses both targets, as with
the reference arithmetic.

Seeds 7 to 9 were run last as a further check, with the reference
arithmetic as well (no arguments):

.. list-table:: Seeds 7 to 9
   :header-rows: 1

   * - form
     - residual at 2^21 (fs rms)
     - worst under drift (fs rms)
   * - reference
     - 6.07, 1412.85, 8.25
     - 10.33, 1412.60, 11.24
   * - recommended
     - 6.11, 312.29, 10.01
     - 13.56, 311.71, 10.65

Both fail on seed 8, where pattern 1 never comes down (1408 fs at window
416 in the reference, with 1.7 % of gain error). In the reference run a lane
was held for most of the run and the power-spread rule froze gain and skew
on 198 windows, so this is a failure of the loop on that draw and not of the
arithmetic. Its cause is the skew regressor, and with the statistics' own
differentiator both forms pass seed 8 (see "The skew regressor and the moment phases"). The recommended form misses
seed 9 by 0.01 fs, where the reference passes at 8.25 fs. Over the nine
seeds each form misses the residual-skew target on two and the drift target
on one.

Weak points
-----------

* The statistics cost about 850 multiplies a beat in the reference form.
  The recommended signed-digit form needs no multiplies in the lane parts
  and comes to about 177,000 cells, still nearly twice today's bdl_stats,
  and the statistics' own differentiator adds about 68,000. The only forms
  that halve the statistics, with fewer instants, did not hold the targets.
  The cell figures are estimates from counts, not synthesis.
* The width of u in the products (16 bits in the estimate) is assumed, and
  the model does not limit it.
* The rounded lane parts also feed the moments and raise det(M_1) by about
  a quarter. The moment engine could take the full lane parts instead,
  which was not run.
* The options were compared on one run per seed, and a change of the
  arithmetic moves a seed's result by several fs. Only large differences
  between forms are resolved.
* Seeds 4 and 8 failed with the reference statistics because the skew
  filter's d, used as the skew regressor, is not a delay over pattern 1's
  band, and because the moment instants sample half the phases. The fixes
  are rules on the statistics and rest on nine seeds and the open-loop
  test. The account of the moment phases is our reading of the figures and
  was not derived. With the 33-tap d alone a pure pattern 1 of 707 fs rms
  is acquired but one of 1061 fs rms ends at 522.80 fs. With both rules
  1061 fs rms is acquired and 1414 fs rms ends at 17.04 fs. Seed 8 starts
  at 770 fs rms of pattern 1, so a draw with a somewhat larger pattern 1
  can still fail.
* With the 33-tap d every seed of nine meets both targets in both
  arithmetic forms, but seed 9 only by 0.24 fs with the reference
  arithmetic. With the recommended arithmetic and all moment phases as well
  seed 8 missed at 11.19 fs, and we have not found why. Pattern 1 still sets the
  margins, through its valley and its noise, and its conditioning with the
  33-tap d is about half what the reference showed.
* Spreads of +-3 ps are acquired, but +-3.5 and +-4 ps end at 36.83 and
  77.89 fs and the held-lane runs at 140 to 170 fs, even with both rules.
  We think the skew filter's shape in the part of the correction beyond the
  DTC's range sets this, which was not tested. The held-lane handling is
  unproven as a result.
* The power-spread rule (12.5 %) freezes gain and skew once a loop has
  walked to about 1 % of gain error on broadband input, and then keeps it
  from walking back. It caused none of the failures here, but it holds one
  in place.
* The model applies the held corrections to y with the skew filter's d, and
  forms the statistics' own d afterwards.
* The drift margin rests on the final skew exponent of 15, and the
  acquisition margin on the same exponent not being larger.
* The window gap is kept on an estimate of the loop's work, not a count.

Earlier design
--------------

The first release's H was the fourth convolution power of an eleven-sample
moving sum, modulated to Nyquist (41 taps), with only every fourth beat
counted, and lane-wise sign loops on B_k - B_0 and C_k. The top-level runs
on the RTL gave 883 and 985 fs rms in that mode and 705 fs in statistics
mode on band-limited noise, against the target of 10 fs. The lane-wise loops
wander along the valley where a pattern's gain image cancels its skew image,
which is what the per-pattern solve removes.
