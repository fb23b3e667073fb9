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
* Every sixteenth instant (with its phase turning so that all sixteen
  phases are sampled) the moments are taken: Z_m and W_m are the 16-point
  transforms of the u_k and v_k across lanes, and the window sums
  ``P0 = sum |Z_m|^2``, ``P1 = sum Z_m conj(W_m)`` and ``P2 = sum |W_m|^2``
  are kept per pattern.

In trim-only the statistics path forms d from the front output with the
skew filter's differentiator and applies c_k = T_k - q_k Q to it off the
output path, so it sees exactly what the corrector's statistics see.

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
of y and d.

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
drift target. No pattern fell back on noise,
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
--exclude=5``) put lane 5 past the code range after re-centering. The other
lanes ended at 399 fs rms on seed 1 and 1025 fs on seed 2, with the gain
error above 0.8 %, so the held-lane handling is not shown to work. Removing
the held part through the moments instead (``--held-through-moments``) ended
at 717 fs on seed 1. The same
spread with lane 5 at +4 ps, which holds nothing, also ended at 254 fs on
seed 1 (``--set-skew=5:4000 --set-skew=6:-4000``). In all three runs most of
the residual is pattern 1, far along its valley, with a gain error of 0.5 to
1.2 %. The solver gears were chosen for skews up to 2 ps, and the failures
stand until large spreads are acquired.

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

The Cramer-Rao bound per lane pattern for this input and guard band is
computed separately, and its figures belong in this section.

Weak points
-----------

* The statistics cost about 850 multiplies a beat, far more than today's.
* Large skew spreads (8 ps) are not acquired, and the held-lane handling is
  unproven as a result.
* The residual-skew target is missed on one seed in six (12.99 fs on seed
  4), and the margin on the others is 0.8 to 4.7 fs. Pattern 1 sets both,
  through its valley and its noise.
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
