Residual filter and out-of-band solver
======================================

The out-of-band solver takes the gain and skew errors from the band between
3.2 GHz and Nyquist, where a band-limited input leaves only the images of the
lane mismatch and the converter noise. It works on lane patterns instead of
lanes. For each pattern m = 1 to 8 it forms the gradient of one residual
energy and the moments that make up its Hessian, and takes one sign step per
real degree of freedom in the direction of the Newton step. The interface
specification defines the statistics and the solver bit-exactly (sections
"Solver statistics" and "Out-of-band solver"), and the transaction model
implements exactly that form. This note gives the reasons for the form, what
the model measured with it, and the forms we tried and did not take. No
figure here comes from the RTL.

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
* Every sixteenth instant the lane parts are transformed across lanes and
  the moments P0, P1 and P2 of each pattern are summed. The instant is chosen
  by floor(i / 16) mod 16 = i mod 16, which with two instants a beat samples
  the phases 0 to 7 only.
* In the corrector the skew regressor is a 33-tap differentiator of the
  statistics' own, applied after the held corrections. The skew filter's
  15-tap d is within 6 % of a delay only, and over pattern 1's band its
  shape error bends pattern 1's Newton step along its valley. With it the
  model failed seeds 4 and 8 on noise (12.99 and 1412.85 fs).
* Trim-only's statistics path forms d with the skew filter's 15 taps,
  applies c_k = T_k - q_k Q with it off the output path, and uses the same d
  as the regressor.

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
33-tap differentiator adds about 1,350 adders a beat (about 68,000 cells).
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

A pattern falls back when det(M_m) < (P0 P2) >> DET_SHIFT (14), when its P2
is below the sum of P2 over the patterns shifted right by P2_SHIFT (12), and
during the first WARM_UP (8) windows after a clear. In hybrid mode a pattern
that falls back takes its step from the in-band errors of the same window,
transformed the same way: the variance differences for gain and the
running-sum MSD errors for skew. Its skew step waits until the gain gear is
within GEAR_SLACK (6) bits of final, because the solver's gain gear runs for
288 windows. Out-of-band-only mode gives such a pattern no step.

The fixed point is b = c = 0 whatever the moment estimates, as long as M_m
stays non-singular, so errors in the moments cost speed, never bias. A sign
step per degree of freedom moves weak and strong patterns at the same rate.
An overrange on any lane freezes gain and skew for the window, because its
clipped statistics enter every pattern.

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
3.0 GHz and 100 dB down from 3.2 GHz. They start from reset and write no
register. Windows are 4096 beats, and 2^21 cycles hold 430. The residual is
taken against the injected skews, less the applied DTC code and, in the
corrector, the digital coefficient, with the mean over the lanes removed.
The gain error is the rms of the lane gains against their mean. The drift is
1 fs per 2^16 cycles on every lane in a random direction, for 2^21 cycles
after the acquisition, and the worst figure is over residuals taken every 4
windows. The targets are 10 fs rms within 2^21 cycles and 15 fs under
drift.

.. list-table:: Corrector on noise, ``make model-study MODEL_STUDY_ARGS="--seed=N --drift=1 --drift-cycles=2097152"``
   :header-rows: 1

   * - seed
     - residual at 2^21 (fs rms)
     - gain error (ppm rms)
     - first under 10 fs (window)
     - worst under drift (fs rms)
   * - 1
     - 7.29
     - 142
     - 206
     - 11.51
   * - 2
     - 7.77
     - 98
     - 186
     - 11.15
   * - 3
     - 6.35
     - 78
     - 170
     - 10.80
   * - 4
     - 9.82
     - 206
     - 420
     - 12.62
   * - 5
     - 9.22
     - 140
     - 158
     - 13.54
   * - 6
     - 10.76
     - 236
     - never
     - 11.68
   * - 7
     - 5.78
     - 76
     - 194
     - 11.37
   * - 8
     - 7.91
     - 117
     - 149
     - 13.76
   * - 9
     - 5.44
     - 103
     - 204
     - 10.90

Every seed meets the drift target. Seed 6 misses the residual-skew target
at 10.76 fs, and seed 4 reaches it only in window 420. The same statistics
started after a commit of the same gears (the study's earlier runs) ended at
8.82, 5.29, 5.98, 5.57, 8.02, 7.35, 7.89, 6.87 and 6.38 fs on seeds 1 to 9,
so moving the schedule by about a thousand cycles moves a seed by up to
4 fs. We count a miss on any seed as a miss of the form. No pattern fell
back on noise after the warm-up, and gain and skew were frozen on 1 to 4
windows of 430, by an overrange or by the power spread.

.. list-table:: Trim-only on noise, same runs with ``--trim-only``
   :header-rows: 1

   * - seed
     - residual at 2^21 (fs rms)
     - worst under drift (fs rms)
     - code changes, windows 215 to 430
   * - 1
     - 11.72
     - 18.83
     - 3
   * - 2
     - 418.02
     - 418.12
     - 11
   * - 3
     - 13.71
     - 17.48
     - 3

Trim-only's residual is the DTC quantization of T (14.4 fs rms for a uniform
error), so it misses both targets by design on seeds 1 and 3. Seed 2 fails:
pattern 1 stays at 423 fs with 0.64 % of gain error, the failure that the
15-tap regressor caused in the corrector. With the 33-tap differentiator in
trim-only's statistics path as well (for c and as the regressor), seeds 1 to
3 ended at 11.72, 15.64 and 13.71 fs and 20.57, 19.56 and 19.09 fs under
drift. That run used a patched copy of the model, since the model keeps the
15-tap d that the engine builds.

Tones
~~~~~

``make model-acquire ACQUIRE_ARGS="seed=N windows=240"`` runs the mismatch of
the testbench's skew convergence test (lane 0 at +2 % and +2 ps, lane 9 at
-2 %, lane 6 at -2 ps) on a -1 dBFS tone at 1.3 GHz, from reset, for 240
windows. With ``limits spurs`` the mismatch sits at its limits, as in the
skew spur sweep, and after the run the model's output is captured on eight
tones from 100 MHz to 3.2 GHz and measured by the testbench's spur script
against -78 dBFS.

.. list-table:: Tone runs of the reset configuration
   :header-rows: 1

   * - run
     - arguments
     - skew after 240 windows (fs rms)
     - worst spur (dBFS)
   * - corrector, seed 1
     - ``seed=1 windows=240``
     - 4.24
     -
   * - corrector, seed 2
     - ``seed=2 windows=240``
     - 1970.07
     -
   * - corrector, seed 3
     - ``seed=3 windows=240``
     - 2.36
     -
   * - corrector, seed 4
     - ``seed=4 windows=240``
     - 127.22
     -
   * - trim-only, seed 1
     - ``trim_only seed=1 windows=240``
     - 71.18
     -
   * - corrector, limits
     - ``limits spurs seed=1 windows=240``
     -
     - -36.1
   * - trim-only, limits
     - ``trim_only limits spurs seed=1 windows=240``
     -
     - -55.1

The reset configuration fails on tones. On seeds 2 and 4 pattern 1 passes
its tests from the end of the warm-up (``trace`` shows SOLVER_STATUS at
0x1FC), and its out-of-band step walks gain and skew away. We read this as
follows. On a tone, pattern 1's input band (2.75 to 3.55 GHz) holds nothing
but the mismatch images of the tone, about 35 dB below it at the start, so
its P2 clears the threshold of P2_SHIFT = 12 and its moments have more than
one component. Its gradient then comes from images of images. The earlier
tone runs of the study, with full-precision statistics on its own mismatch
draw, had every pattern fall back. Statistics-only mode with
the new gears is no answer either: its skew loop waits for the gain gear to
be final, which takes 288 windows, and it ended at 1184 to 1361 fs on seeds
1 to 4 (``write=0x080:0x0C0F``).

With P2_SHIFT = 10 (``write=0x0B8:0x08660A0E``) every pattern falls back on
the tone. The corrector then ended at 4.24, 3.81, 2.36 and 3.56 fs on seeds
1 to 4 and at -80.5 dBFS in the spur sweep, and trim-only at 11.88 fs on
seed 1. Trim-only at its limits still failed (128.20 fs, -56.1 dBFS),
because its codes start to follow T only when the gain gear comes within
GEAR_SLACK of final, after about 100 windows, and then do not settle within
240. On noise the same threshold leaves pattern 8, whose P2 share is
0.0015, a margin of 1.6, and it moved the corrector's noise figures as in
the table below.

.. list-table:: Corrector on noise with P2_SHIFT = 10, ``--solver-cfg=0x08660A0E`` added
   :header-rows: 1

   * - seed
     - residual at 2^21 (fs rms)
     - first under 10 fs (window)
     - worst under drift (fs rms)
   * - 1
     - 6.88
     - 337
     - 14.33
   * - 2
     - 9.89
     - 415
     - 11.49
   * - 3
     - 9.48
     - 226
     - 15.06
   * - 4
     - 11.03
     - 271
     - 13.24
   * - 5
     - 5.76
     - 297
     - 11.81
   * - 6
     - 6.82
     - 314
     - 10.18
   * - 7
     - 5.54
     - 184
     - 11.57
   * - 8
     - 8.92
     - 257
     - 10.20
   * - 9
     - 11.01
     - 194
     - 11.76

With P2_SHIFT = 10 seeds 4 and 9 miss the residual-skew target and seed 3
misses the drift target by 0.06 fs, and acquisition is slower on most seeds.
The runs commit SOLVER_CFG first, which moves the schedule, so part of the
difference is the scatter above. Neither threshold meets every target on
both inputs, and the reset mode and threshold remain open.

Weak points
-----------

* The reset configuration fails the tone cases above, on two seeds of four,
  and its spurs reach -36 dBFS. Hybrid mode as the reset mode rests on the
  blind test rejecting pattern 1 on tones, which the threshold of 12 does
  not do once the images are large. A threshold of 10 passes the tones in
  the corrector but costs two noise seeds.
* Trim-only on a tone at its limits did not settle within 240 windows in
  hybrid mode with either threshold.
* Trim-only with the 15-tap regressor fails seed 2 on noise at 418 fs.
* Seed 6 misses 10 fs on noise, and seeds 4 and 5 pass by less than 1 fs.
  The runs resolve only large differences, because moving the schedule by
  a commit moves a seed by several fs.
* Pattern 1 sets the margins, through its valley and its noise, and its
  conditioning is about 0.001. The moment instants sample half the phases
  of a beat. Taking all sixteen helped alone but failed seed 8 at 11.19 fs
  together with the shipped arithmetic, and we have not found why.
* Spreads of +-3 ps are acquired, but +-3.5 and +-4 ps ended at 36.83 and
  77.89 fs and the held-lane runs at 140 to 170 fs in the study's form. We
  think the skew filter's shape in the part of the correction beyond the
  DTC's range sets this, which was not tested, so the held-lane handling is
  unproven. These runs were not repeated on the shipped form.
* The power-spread rule (12.5 %) freezes gain and skew once a loop has
  walked to about 1 % of gain error on broadband input, and then keeps it
  from walking back.
* The cell figures are counts, not synthesis, and the window gap is kept on
  an estimate of the loop's work.

Forms tried and not taken
-------------------------

Each form below was run on the study's setup, after a commit of the solver
gears, with ``make model-study`` and options that the model no longer has.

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
