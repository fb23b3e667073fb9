Residual filter and out-of-band solver
======================================

The out-of-band solver takes the gain and skew errors from the band between
3.2 GHz and Nyquist, where a band-limited input leaves only the images of the
lane mismatch and the converter noise. It works on lane patterns instead of
lanes. For each pattern m = 1 to 8 it forms the gradient of one residual
energy and the moments that make up its Hessian, and takes one sign step per
real degree of freedom in the direction of the Newton step. The
Badalona-TIADC interface specification defines the statistics, the solver and
its freeze reasons bit-exactly (sections "Solver statistics", "Out-of-band
solver" and "Qualification"), and the transaction model implements that form.
This note gives the reasons for the form, what the model and the RTL measured
with it, and the forms we tried and did not take. Every figure is from the
transaction model unless it is marked as an RTL figure.

The residual filter
-------------------

The residual is u = G * y, and the energy that the loops descend is the sum
of u^2 over a set of instants. G is a Kaiser low-pass modulated to Nyquist
by (-1)^t, with 193 taps (96 either side) and a gain of about 2^16 at
Nyquist. H = G * G is the filter that the gradient carries, and its response
is the power gain of G, so it is never negative.

G is evaluated only at the instants used, as a full-rate convolution, and no
stage is decimated before the products. A decimated moving sum would fold
the bands around multiples of fs/R onto the guard band, and nothing after it
could remove them. There is therefore no aliasing term, and the leakage of
the signal band is the stopband of H.

``make model-study MODEL_STUDY_ARGS="--filter"`` checks the budget on the
taps the model uses and fails when it is missed:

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

The sum over the instants of u u_k, where u_k is the part of u that comes
from lane k's samples, is the exact gradient of the energy with respect to
lane k's gain, whatever set of instants is used, as long as every instant
takes all sixteen lanes. The same sum with v_k, the filter applied to lane
k's skew regressor, is the gradient with respect to lane k's skew. The
shipped statistics are built on that:

* Two instants a beat, on lanes p and p + 8, with p turning by one lane
  every beat, so every phase of the beat is weighted equally. An uneven
  weighting leaves a lane-dependent bias from the signal band's leakage
  through G.
* The instants start 9 beats into the window and end well before its last
  beat, so G and the regressor never reach a beat measured with other
  coefficients. Their count is a multiple of 256 (7936 in a window of 4096
  beats).
* B_k and C_k are kept together with the Nyquist sums of u, u_k and v_k.
  The loop uses N B_k - (sum (-1)^j u)(sum (-1)^j u_k), which is N times the
  gradient of the energy of u without its Nyquist component. A lane offset
  pattern m = 8 is a tone at Nyquist that G passes, and on noise the offset
  loop leaves more of it than the converter noise puts into the guard band.
* The two products of a beat enter B and C as one term. A sum of B, C or the
  moments that leaves the 56-bit range stops on the bound it crossed and
  takes no further terms in that window. Its saturation flag then freezes
  gain and skew for the window.
* Every sixteenth instant the lane parts are transformed across lanes and
  the moments P0, P1 and P2 of each pattern are summed. The instant is chosen
  by floor(i / 16) mod 16 = i mod 16, which with two instants a beat samples
  the phases 0 to 7 only.
* In both variants the skew regressor is a 33-tap differentiator of the
  statistics' own, applied after the held corrections. The skew filter's
  15-tap d is within 6 % of a delay only, and over pattern 1's band its
  shape error bends pattern 1's Newton step along its valley. With it the
  model failed seeds 4 and 8 on noise (12.99 and 1412.85 fs).
* Trim-only's statistics path forms d with the skew filter's 15 taps and
  uses it only to remove c_k = T_k - q_k Q and the held skew, off the output
  path. The regressor is the same 33-tap differentiator as in the corrector,
  applied to the result. In trim-only y_s is complete one beat later and the
  regressor two beats later than in the corrector, so trim-only's pipeline
  evaluates the same instants one beat later, within the same 9-beat
  margin. With the 15-tap d as regressor trim-only stalled on seed 2 (see
  Forms tried and not taken).

The arithmetic is cheap enough for adders alone. The taps are written in
canonic signed digits (630 digits for 193 taps), y and d are rounded by 2
bits before G, every term is rounded to 4 guard bits below the lane part, and
the lane parts are rounded by 8 more bits before the products and the
moments. u is summed from the lane parts before that last rounding, so the
rounding is not correlated with u and adds no bias to B and C. The widths
follow from the taps for any input: u takes 21 bits, the rounded u_k 10 bits
and the rounded v_k 12 bits, and the model stops with an error if any of
them is exceeded. Rounding y by 2 bits adds 3 % to the converter floor of
0.173 LSB^2 per sample.

By our count from the taps this needs about 2456 adders of 22 and 24 bits
and 80 multiplies a beat for the lane parts and the products, about 177,000
cells at 600 cells for a 16x16 multiplier and 40 for a 16-bit adder, and the
33-tap differentiator adds about 1,350 adders a beat (about 68,000 cells) in
both variants.
The count leaves out the history of y and d, the accumulators and the
selection of the rotating instant, so it is a lower bound and not a
synthesis figure.

The solver
----------

At the end of each window the loop runs, for the gain and total skew of
both variants:

* The sixteen corrected B_k and C_k are brought to 24 bits by one common
  shift and transformed across lanes into b_m and c_m (28-bit), with
  X_m = sum x_k exp(-2 pi i m k / 16).
* The moments are averaged across windows. The average is loaded by the
  first window after a clear and then moves by (window - average) >> s,
  where s is the bit length of the number of windows averaged, up to
  MOMENT_LEAK (6), so the time constant is 64 windows and the first windows
  count about equally. Windows with an overrange or a saturated solver sum
  are left out. Reset, calibration restart and a commit that lands CAL_CTRL
  clear it.
* For each pattern the moments are brought to 24 bits by a shift of their
  own, and e_G = P2 b - P1 c and e_T = P0 c - conj(P1) b are formed (56-bit,
  saturating). With this transform convention these are det(M) times the
  Newton step of gain and of total skew.
* Each real degree of freedom takes a step of 2^e of its loop's gear with
  the sign of e_G or e_T. The inverse transform of the signed steps is a sum
  of constant twiddles, and the increment of lane 0 is subtracted from every
  lane. The gains take g -= step and the totals T += step, followed by the
  midrange re-centering, the clamps and the trim.

Every pattern falls back during the first WARM_UP (8) windows after a clear,
when the band of any pattern holds less than 2^-7 of the sum S0 of P0 over
the patterns (the band test), and when any pattern's det(M_m) < (P0 P2) >>
max(0, DET_SHIFT - Q[m]), with DET_SHIFT of 15 and Q[m] of 3 for pattern 1
and 4 for the others (the conditioning test). Each pattern also has two
tests of its own. It falls back when det(M_m) < (P2 sigma_m) >> max(0,
DET_SHIFT - R[m]), with R[m] from 0 for pattern 1 to 9 for pattern 8 and
sigma_m the sum of P0 over the patterns, each term capped at S0 / 8, at the
pattern's own scale (the resolution test). It falls back when its P2 is
below the same capped sum of P2 shifted right by P2_SHIFT (10). In hybrid
mode a pattern that falls back takes its step from the in-band errors of the
same window, transformed the same way: the variance differences for gain and
the running-sum MSD errors for skew. Its skew step waits until the gain gear
is within GEAR_SLACK (6) bits of final, because the solver's gain gear runs
for 288 windows. Out-of-band-only mode gives such a pattern no step.

The exact Newton step has its fixed point at b = c = 0, and errors in the
moments then cost speed, never bias, but only where every pattern's b and c
vanish at the right gains and skews alone. The sign steps see the moments of
the corrected output, whose mismatch images correlate each pattern's
regressors with the others' at the level of the mismatch. On broadband input
that correlation shrinks with the errors, and the solve converges. It fails
in two ways. Where a pattern's own input leaves det(M_m) / P2, the power of
its gain regressor that the skew regressor does not explain, near the level
of the images, that pattern's steps follow the other patterns' errors along
G_m = -j w T_m and walk gain and skew away. The resolution test compares
that power with the input power of every band, capped per band so that a
tone that dominates one or two bands does not raise the bar of the others.
Where a strong tone dominates a band, its images are strong enough to pull
every solved pattern, even those whose bands the noise resolves. The tone
lowers det(M_m) / (P0 P2) of its band as it grows, and the conditioning test
then stops the whole solve. A sign step per degree of freedom moves weak and
strong patterns at the same rate. An overrange on any lane freezes gain and
skew for the window, because its clipped statistics enter every pattern.

The reset SOLVER_CFG is 0x0866_0A0F. On band-limited noise below 3.2 GHz
det(M_m) / (P0 P2) is about 2^-10.1 for pattern 1, 2^-7.7 to 2^-2.8 for
patterns 2 to 7 and 1 for pattern 8, and det(M_m) / (P2 sigma_m) about
2^-14.2 for pattern 1, 2^-10.5, 2^-10.0, 2^-9.4, 2^-8.5, 2^-7.4 and 2^-5.6
for patterns 2 to 7 and 2^-2.8 for pattern 8 (``make model-study
MODEL_STUDY_ARGS="--dets"``). The conditioning thresholds lie 1.9 bits or
more under these. R[m] puts the resolution threshold of patterns 2 to 8
about three bits under them, and that of pattern 1 at 2^-15, 0.8 bit under.
The model study gave these outcomes:

* A single tone fills the bands of at most three patterns and leaves the
  others far below 2^-7 of S0, so the band test makes every pattern fall
  back. Without the band test, patterns solved on single tones at 100 to
  350 MHz, 0.8 GHz and 1.0 GHz and walked gain and skew away.
* Four tones at 210, 1130, 1990 and 2870 MHz fill every band with one tone
  each. Patterns 1 to 6 fail the conditioning test, and every pattern falls
  back. With one threshold of 2^-14 on det(M_m) / (P0 P2) for every
  pattern, applied per pattern, patterns 5 to 8 were solved here and the
  gain error rose from 5,650 ppm rms at window 8 to 17,100 at window 44
  (``--tones=1911,10285,18113,26123 --tone-dbfs=-13.3``).
* Eight tones from 130 to 2820 MHz put two tones in each band of patterns 2
  to 8, and those patterns are solved and converge, while pattern 1, whose
  band holds one tone in the transition of G, stays at 2^-16.3 of its
  resolution test and falls back. The gain error falls from 4,800 ppm rms at
  window 8 to 412 ppm at window 64. With that tone moved from 2760 to
  3190 MHz in steps of 10 MHz and the other seven kept, every pattern fell
  back at 41 of the 44 points and pattern 1 alone at the other three. The
  gain error grew only at 2770 MHz, from 5,780 to 7,130 ppm rms in 64
  windows, under the in-band steps with every pattern falling back. The
  scan ran from a temporary script that is not in the tree.
* A -10 dBFS tone at 1.3 GHz over noise of 300 LSB rms takes pattern 5 to
  2^-9.2 of the conditioning test and leaves every pattern solved. After 400
  windows the residual is 8.72 and 9.45 fs rms on two draws of the errors,
  12.20 fs in trim-only, and 9.81 fs on ``solver_mixed``'s input. Without
  the caps pattern 1 fell to 2^-15.5 and fell back, and without them on P2
  pattern 8 fell back for want of P2, and each left 100 to 330 fs in its
  pattern.
* The same tone moved over the band gives a residual after 400 windows of
  6.2 to 11.5 fs at 0.7, 1.0, 2.3 and 2.6 GHz, every pattern solved. At 1.6
  and 2.0 GHz pattern 8 falls back for want of P2 and keeps 124 and 63 fs,
  and at 150 MHz pattern 1 falls back on its resolution test and keeps
  280 fs. At 2.9 and 3.1 GHz the conditioning test stops the solve and the
  in-band steps reach 171 and 143 fs. At -20 dBFS every position is solved
  and ends at 5.4 to 16.1 fs.
* Tones at -17 to -9 dBFS near 3 GHz over noise of 250 LSB rms, and -9 dBFS
  at 2.6 GHz, fail the conditioning test. Before that test existed, they
  were solved and walked the skew error from 1,145 fs rms up to 1,300 to
  2,900 fs. With it, every pattern falls back and the in-band steps take the
  error down to 88 to 438 fs in 250 windows.
* Noise that stops at 3.0 GHz leaves pattern 1's band with input from 2.75
  to 3.0 GHz only, at 2^-15.2 to 2^-15.6 of its resolution test, and
  pattern 1 falls back while the others are solved. Its skew then moves only
  with the in-band errors. After 2^21 cycles the residual is 309.23, 507.11
  and 150.31 fs rms on seeds 1 to 3 (trim-only 311.25, 505.35 and
  158.42 fs), and after 400 windows of the smaller mismatch 317.80 and
  493.77 fs, with the gain error at 180 to 215 ppm. When pattern 1 was
  solved there, the gain error stayed at 4,000 ppm on one draw. Noise that
  stops at 3.1 GHz leaves pattern 1 near its threshold. With the mismatch of
  the residual-skew runs it falls back (301.17, 495.88 and 146.70 fs), and
  with the smaller mismatch it is solved (2^-14.9, 23.44 and 15.64 fs).

These runs used ``make model-study`` with the options given. The noise runs
of 2^21 cycles keep its defaults, the mismatch of the residual-skew target,
and add ``--edge``. The tone-over-noise cases and the smaller mismatch use
``--offset=10 --gain=0.01 --skew=2000 --noise=300 --windows=400``, with
``--tone-bin=11833 --tone-dbfs=-10 --tone-and-noise`` for the tone at
1.3 GHz, and the tones near 3 GHz ``--noise=250 --windows=250``.

P2_SHIFT keeps a pattern out of the solve when its own regressor band is
weak against the others. On noise the capped sum C2 is 0.63 of the P2 sum,
and the threshold of 10 leaves pattern 8, at 0.0024 of C2, a margin of 2.5.

The loop keeps the gain and total skew it wants in 36-bit values and applies
them within the coefficient range and the trim's clamp. The difference, the
held correction, is applied to the next window's statistics off the output
path (y + y g_h 2^-20 - c_h d 2^-22), saturated to 16 bits, so the solver
sees the lanes as if every correction had been applied.

The gears are the reset values:

.. list-table::
   :header-rows: 1

   * - register
     - value
     - meaning
   * - GAIN_STEP
     - 0x0C15
     - start exponent 21 (0.05 % a step), final 12
   * - GAIN_GEAR
     - 32
     - windows per gear
   * - SKEW_STEP
     - 0x0F16
     - start exponent 22 (34 fs a step), final 15
   * - SKEW_GEAR
     - 32
     - windows per gear

A sign step per pattern moves each lane by up to about three times the step,
so the statistics-only gears are too coarse and too quick for the solver.
The final skew exponent of 15 balances drift against acquisition.

Guard-band freeze
~~~~~~~~~~~~~~~~~

The solver takes everything in the guard band for mismatch images, and a
signal there would drive it away. In hybrid and out-of-band-only mode gain
and skew are therefore frozen (FRZ_GUARD) when the energy of u, the sum of
B_k over the lanes, exceeds the total AC power of the window. In the scale of
the statistics a signal that G passes whole gives a ratio of about 32, so
the rule holds when more than about 1/32 of the input power lies in the
guard band. We measured the ratio on the transaction model's statistics (no
make target prints it):

.. list-table::
   :header-rows: 1

   * - input
     - sum of B_k / AC power
   * - -1 dBFS tone at 3.55 GHz
     - about 31
   * - -1 dBFS tone at 3.25 GHz
     - 2.2
   * - largest mismatch images, tone at 3.2 GHz
     - at most 0.011
   * - the study's noise, at the start
     - 0.0012

The mismatch images and the noise sit two to three decades below the
threshold, so the rule does not act on the noise runs below or on the
images of the tone runs.

Gradient check
~~~~~~~~~~~~~~

``make model-study MODEL_STUDY_ARGS="--seed=1 --check=20 --cycles=110000"``
keeps window 20 (7936 instants), recomputes the lane parts of u and v in
double precision from its y and d, and compares:

* the finite-difference gradient of the energy, with one lane's gain or skew
  perturbed, against the model's B_k and C_k. The worst difference is
  2.6e-3 of the largest value, from the rounding of the lane parts.
* the change of (b_m, c_m) for a step on one pattern against M_m times the
  step. The worst difference is 3.9 % of the change, from the finite window,
  which is not exactly circulant.
* one full Newton step from the window's own b, c and moments, which leaves
  3.3 % of the gradient.

Information bound
-----------------

We bounded the skew accuracy that any unbiased estimator can reach on the
residual-skew input within 2^21 cycles. To first order the output is
y[n] = x(n Ts) (1 + g_k) + tau_k x'(n Ts) + noise. A lane pattern m moves the
input at f to f + m fs/16, with the gain image G_m X(f) and the skew image
j 2 pi f T_m X(f). We give the Cramer-Rao bound on T_m with G_m as an
unknown nuisance, per real degree of freedom. A pattern 1 to 7 adds twice
that figure to the rms over the lanes, and pattern 8 adds it once.
``python3 dv/scripts/oob_bound.py`` prints the bounds and checks them on
simulated records, whose errors came within 0.93 to 1.08 of the bounds.

The input is the testbench's noise at 350 LSB rms, flat to 3.0 GHz and
stopped from 3.2 GHz, with 0.3 LSB rms of thermal noise and 12-bit rounding.
The bound is local and holds once the images are small against the
converter floor.

* In band, where the spectrum is flat, the gain and skew images of a pattern
  are the same complex number at every frequency, so the two are separated
  only at the band edge and where a pair wraps around Nyquist. Below 3.0 GHz
  patterns 1 and 2 cannot be separated from gain at all. With the gain known
  the in-band bound is 168 fs rms per lane, and with an edge at 3.2 GHz it is
  11.1 fs, but that edge information is out-of-band information in
  disguise.
* In the guard band each pattern is a linear regression on the input band
  that it maps there. With the gain unknown the skew information is the
  power-weighted spread of w over that band. It grows with the cube of the
  band's width and hardly depends on where the band lies, so patterns 2 to 7
  get the same bound (0.28 fs per degree of freedom from 3.2 GHz). Pattern 1
  does worse (1.02 fs), because its band runs into the input's roll-off, and
  its conditioning det(M_1)/(P0 P2) is 0.0011. Pattern 8 needs no
  separation.
* All patterns together give 2.5 fs rms per lane from 3.2 GHz, 4.1 fs from
  3.3 GHz and 8.5 fs from 3.4 GHz. G is 3 dB down at 3.284 GHz, so its own
  bound lies between the first two.

The 10 fs target is therefore about three times the bound of the shipped
filter before any loss in the sign loops, and the shipped form reaches 5.4
to 10.8 fs at 2^21 cycles (see below), the rest being the gears and the
moments of pattern 1.

Results
-------

The noise runs use the transaction model on the testbench's sub-ADC, noise
and DTC models, with offsets up to 20 LSB, gains up to 2 % and skews up to
2 ps (lane 0 at +2 % and +2 ps, lane 6 at -2 % and -2 ps), DTC step errors
up to 3 %, 0.3 LSB of thermal noise, and noise at 350 LSB rms flat to
3.0 GHz and 100 dB down from 3.2 GHz. They start from reset. Windows are
4096 beats, and 2^21 cycles hold 430. The residual is
taken against the injected skews, less the applied DTC code and, in the
corrector, the digital coefficient, with the mean over the lanes removed.
The gain error is the rms of the lane gains against their mean. The drift is
1 fs per 2^16 cycles on every lane in a random direction, for 2^21 cycles
after the acquisition, and the worst figure is over residuals taken every 4
windows. The targets are 10 fs rms within 2^21 cycles and 15 fs under
drift.

.. list-table:: Corrector on noise, from reset, ``make model-study MODEL_STUDY_ARGS="--seed=N --drift=1 --drift-cycles=2097152"``
   :header-rows: 1

   * - seed
     - residual at 2^21 (fs rms)
     - first under 10 fs (window)
     - worst under drift (fs rms)
   * - 1
     - 7.29
     - 206
     - 11.51
   * - 2
     - 7.77
     - 186
     - 11.15
   * - 3
     - 6.35
     - 170
     - 10.80
   * - 4
     - 9.82
     - 420
     - 12.62
   * - 5
     - 9.22
     - 158
     - 13.54
   * - 6
     - 10.76
     - never
     - 11.68
   * - 7
     - 5.78
     - 194
     - 11.37
   * - 8
     - 7.91
     - 149
     - 13.76
   * - 9
     - 5.44
     - 204
     - 10.90

Seed 6 misses the residual-skew target, and every seed meets the drift
target. We count a miss on any seed as a miss of the form. These runs carry
the band test, which no noise run fails, and start from reset with no
register write.

.. list-table:: Trim-only on noise, from reset, ``make model-study MODEL_STUDY_ARGS="--seed=N --drift=1 --drift-cycles=2097152 --trim-only"``
   :header-rows: 1

   * - seed
     - residual at 2^21 (fs rms)
     - gain error (ppm rms)
     - worst under drift (fs rms)
     - code changes, windows 215 to 430
   * - 1
     - 14.47
     - 94.7
     - 18.83
     - 5
   * - 2
     - 17.42
     - 141.4
     - 20.63
     - 6
   * - 3
     - 14.93
     - 78.1
     - 19.09
     - 5

Trim-only's residual is the DTC quantization of T (14.4 fs rms for a uniform
error), so it misses both targets by design.

Tones
~~~~~

``make model-acquire ACQUIRE_ARGS="seed=N windows=240"`` runs the mismatch of
the testbench's skew convergence test (lane 0 at +2 % and +2 ps, lane 9 at
-2 %, lane 6 at -2 ps) on a -1 dBFS tone at 1.3 GHz, from reset, for 240
windows. With ``limits spurs`` the mismatch sits at its limits, as in the
skew spur sweep, and after the run the model's output is captured on eight
tones from 100 MHz to 3.2 GHz and measured by the testbench's spur script
against -78 dBFS.

.. list-table:: Tone runs of the reset configuration, ``make model-acquire``
   :header-rows: 1

   * - run
     - ACQUIRE_ARGS
     - skew after 240 windows (fs rms)
     - worst spur (dBFS)
   * - corrector, seed 1
     - ``seed=1 windows=240``
     - 4.24
     -
   * - corrector, seed 2
     - ``seed=2 windows=240``
     - 3.81
     -
   * - corrector, seed 3
     - ``seed=3 windows=240``
     - 2.36
     -
   * - corrector, seed 4
     - ``seed=4 windows=240``
     - 3.56
     -
   * - corrector, limits
     - ``limits spurs seed=1 windows=240``
     - 3.74
     - -80.5
   * - trim-only, seed 1
     - ``trim_only seed=1 windows=240``
     - 14.98
     -
   * - trim-only, seed 2
     - ``trim_only seed=2 windows=240``
     - 22.39
     -
   * - trim-only, limits
     - ``trim_only limits spurs seed=1 windows=240``
     -
     - -55.6

The corrector meets the spur target. Every pattern falls back on the tone,
so its skew comes from the in-band errors. Trim-only misses the spur target
at its limits. Its in-band errors are taken on the output, which carries no
fine correction, and we take the hunting of its codes that solver_trim_tone
shows in the RTL (below) to be the cause. Statistics-only mode with the solver's gears is no answer on tones
either, because its skew loop waits for the gain gear to be final, which
takes 288 windows. It ended at 1184 to 1361 fs on seeds 1 to 4 of the
corrector (``write=0x080:0x0C0F``).

RTL against the model
~~~~~~~~~~~~~~~~~~~~~

``make test-long`` runs the RTL of both variants with the transaction model
checking it beat by beat, so these are RTL figures. The harness's noise
differs from the study driver's, so they do not match the tables above.

.. list-table:: RTL figures, ``make test-long``
   :header-rows: 1

   * - test
     - variant
     - result
   * - solver_residual, seeds 1 to 3
     - corrector
     - 7.50, 8.13 and 6.82 fs rms, under 10 fs from window 397, 309 and 372
       of 431, gain 210, 164 and 166 ppm rms
   * - solver_drift, seeds 1 to 3
     - corrector
     - 12.13, 11.08 and 9.61 fs rms
   * - solver_residual, seeds 1 to 3
     - trim-only
     - 15.31, 13.61 and 16.12 fs rms
   * - solver_drift, seed 1
     - trim-only
     - 28.78 fs rms
   * - solver_residual and solver_drift, seed 1, noise edges of 3.0 and
       3.1 GHz
     - corrector
     - 331.58 and 327.30 fs rms, under drift 331.36 and 327.05 fs rms,
       pattern 1 falling back
   * - solver_residual, seed 1, noise edges of 3.0 and 3.1 GHz
     - trim-only
     - 331.85 and 332.25 fs rms
   * - solver_mixed
     - corrector
     - 14.63 fs rms, every pattern solved
   * - solver_mixed
     - trim-only
     - 20.07 fs rms
   * - solver_held_lane
     - corrector
     - 154.95 fs rms
   * - solver_trim_noise
     - trim-only
     - no code change over 40 updates, 18.31 fs rms
   * - solver_trim_tone
     - trim-only
     - 23 code changes in 40 updates

The last three rows were run before the fallback decision took its present
form, and have not been run since. Their inputs are noise, on which every
pattern was solved under both forms in the other runs, and one tone, on
which every pattern falls back under both.

The corrector's residual and drift runs meet their targets in the RTL.
Trim-only hunts on a tone in the solver modes, because every pattern falls
back to the in-band error of the output, which carries no fine correction.
On noise its codes stay put.

Weak points
-----------

* The corrector misses 10 fs on seeds 4 and 9 of the noise runs and the
  drift target on seed 3 by 0.06 fs. These runs commit SOLVER_CFG first and
  were not repeated from reset.
* Trim-only misses both noise targets by design, and at its limits on a
  tone it misses the spur target at -55.6 dBFS, which we put down to its
  codes hunting on tones in the solver modes.
* On the RTL harness's mixed input (solver_mixed) the residual ends at
  14.63 fs in the corrector and 20.07 fs in trim-only after 2^21 cycles,
  above the noise figures. The corrector gets under 10 fs from update 726
  when run on to 6,291,456 cycles.
* Pattern 1 sets the margins, through its valley and its noise, and its
  conditioning is about 0.001. The moment instants sample half the phases
  of a beat. Taking all sixteen helped alone but failed seed 8 at 11.19 fs
  together with the shipped arithmetic, and we have not found why.
* Spreads of +-3 ps are acquired, but +-3.5 and +-4 ps ended at 36.83 and
  77.89 fs and the held-lane runs at 140 to 170 fs in the study's form. We
  think the skew filter's shape in the part of the correction beyond the
  DTC's range sets this, which was not tested, so the held-lane handling is
  unproven. On the shipped form only the RTL's solver_held_lane was run,
  and it ended at 154.95 fs.
* FRZ_GUARD was measured on the inputs in its table only. We have not
  measured the ratio for tones between 3.2 and 3.25 GHz, where G's edge
  lies.
* The power-spread rule (12.5 %) freezes gain and skew once a loop has
  walked to about 1 % of gain error on broadband input, and then keeps it
  from walking back.
* The cell figures are counts, not synthesis, and the window gap is kept on
  an estimate of the loop's work.

Forms tried and not taken
-------------------------

The first two forms were run with the make targets of the Results section,
on the model as it then was. Every later form was run on the study's setup,
after a commit of the solver gears, with ``make model-study`` and options
that the model no longer has.

P2_SHIFT = 12, the earlier reset value, ended the corrector's noise runs
(``make model-study``, seeds 1 to 9) at 7.29, 7.77, 6.35, 9.82, 9.22, 10.76,
5.78, 7.91 and 5.44 fs, and every seed stayed under 15 fs under drift
(worst 13.76 fs). On tones (``make model-acquire``) seeds 1 to 4 ended at 4.24,
1970.07, 2.36 and 127.22 fs and the spur sweep at -36.1 dBFS, because
pattern 1 passed its tests on the tone's own images and walked away.

Trim-only with the skew filter's 15-tap d as its regressor ended at 11.72,
418.02 and 13.71 fs on noise seeds 1 to 3 (``make model-study`` with
``--trim-only``). Seed 2 stalled with pattern 1 at 423 fs and 0.64 % of
gain error.

Reference arithmetic, with multiplies on the full-precision lane parts and
the skew filter's d as regressor, ended at 5.35, 8.89 and 7.04 fs on seeds 1
to 3 and 13.25, 11.36 and 11.85 fs under drift, but failed seed 4 at 12.99
fs and seed 8 at 1412.85 fs, both on pattern 1. It costs about 852
multiplies a beat, about 541,000 cells by the same count.

The statistics' own 41-tap differentiator passed all nine seeds (5.65 to
7.80 fs with full precision, 5.25 to 8.21 fs with the shipped arithmetic)
for about a quarter more regressor cost than the 33-tap one, which also
passed all nine in that setup (5.29 to 8.82 fs).

Taps rounded to fewer signed digits (533 digits at -56.9 dB) ended at 8.57,
7.30 and 9.95 fs, and together with 2-bit operands at 15.24 fs under drift
on seed 1. Rounded to the stopband target alone (372 digits at -56.2 dB) they
left the noise-weighted leakage at -63.2 dB and stalled pattern 1 on seed 2
at 264.08 fs.

Operands rounded by 3 and 4 bits ended at 7.91, 9.33, 4.76 fs and 10.39,
8.94, 6.95 fs on seeds 1 to 3, so 4 bits misses. Terms rounded to 2 guard
bits ended at 16.66 fs on seed 2 against 5.30 fs with 4.

One instant a beat halves the statistics but missed in every tuning we
tried (5.77, 6.46 and 15.51 fs, or 17.10 fs under drift on seed 1). Two
instants on every second beat passed with the full arithmetic by 0.5 to
0.8 fs only (9.16, 9.35 and 9.50 fs) and missed with 2-bit operands and
8-bit lane parts (11.81 fs on seed 3).

Moment instants that turn through all sixteen phases passed all nine seeds
with the full arithmetic (6.31 to 9.37 fs) but missed seed 8 at 11.19 fs with
the shipped arithmetic and the 33-tap d.

Removing the held part of B and C through the moments, as M_m times the
transform of the held corrections, magnifies the few-percent error of the
moments about thirty times along pattern 1. It ended the held-lane run at
716.82 fs against 399.46 fs for the statistics-path form with the reference
statistics.

The first release's lane-wise out-of-band mode used the fourth convolution
power of an eleven-sample moving sum, modulated to Nyquist (41 taps), on
every fourth beat, with sign loops on B_k - B_0 and C_k per lane. The RTL
gave 883 and 985 fs rms on band-limited noise, and statistics mode 705 fs,
because lane-wise loops wander along the valley where a pattern's gain image
cancels its skew image. Statistics mode in the model on the study's noise,
with the earlier reset gears, ended at 768.72 fs.
