Residual filter and out-of-band mode
====================================

In out-of-band mode the corrector takes its gain and skew errors from the
residual r = H * y, where H removes the signal band below 3.2 GHz and passes
the band from 3.2 GHz to Nyquist. The gain error of lane k is B_k - B_0 and
its skew error is C_k, both defined in the interface specification under
Statistics and Loops. This note records how H was chosen and what the model
measured with it. The short answer is that out-of-band mode misses the
residual-skew target by a wide margin, for a reason that no choice of H can
change, so statistics mode stays the reset default.

The filter
----------

H is the fourth convolution power of an eleven-sample moving sum, modulated
to Nyquist by (-1)^j. It has 41 taps (20 either side), integer coefficients
with a sum of absolute values of 14641, and a shift of 14. Its response is a
product of squared magnitudes, so it is never negative, and it has four-fold
zeros at (1/2 - m/11) fs. The cascade form needs no multiplier: the sign of
every odd sample is flipped, four moving sums of eleven follow, and the sign
of every odd result is flipped back to give u.

The taps are written by ``dv/scripts/oob_taps.py`` into
``rtl/bdl_oob_taps_pkg.sv``. ``oob_taps.py --report`` prints the response:

.. list-table::
   :header-rows: 1

   * - frequency (GHz)
     - 0.5
     - 2.0
     - 2.8
     - 3.0
     - 3.1
     - 3.2
     - 3.3
     - 3.4
     - 3.5
     - 3.6
   * - H relative to Nyquist (dB)
     - -93
     - -69
     - -61
     - -83
     - -44
     - -25
     - -13
     - -5.5
     - -1.3
     - 0

The statistics count only every fourth beat of a window (beats 2, 6, 10 and
so on from the window start), which lets one filter and one pair of
multipliers serve four lanes.

Choice of taps
--------------

We compared designs by the noise of C on band-limited noise, expressed as the
skew step of one lane that moves C by one standard deviation in a 4096-beat
window. The input is white noise to 3.2 GHz at 350 LSB rms with 0.3 LSB of
thermal noise and 12-bit quantization, and the leakage of the signal band
through H dominates the noise. ``oob_taps.py --noise 6`` gives:

.. list-table::
   :header-rows: 1

   * - H
     - span
     - decimation
     - noise per window (fs)
   * - 9-sample sum, fourth power
     - 16
     - 4
     - 167
   * - 11-sample sum, fourth power (chosen)
     - 20
     - 4
     - 39
   * - 11-sample sum, fourth power
     - 20
     - 1
     - 19
   * - 13-sample sum, fourth power
     - 24
     - 4
     - 31
   * - 17-sample sum, fourth power
     - 32
     - 1
     - 17

Least-squares high-pass designs of the same span did far worse (about 900 fs
at a span of 16), and rounding the chosen taps to two or three signed digits
lifted the stopband to about -30 dB, which costs more noise than the
decimation. The 11-sample design with decimation by four was kept because the
longer spans gain little once the decimation is taken into account.

Observability of lane patterns
------------------------------

A skew pattern cos(2 pi m k / 16) across the lanes puts its image of a signal
component at f onto f + m fs/16. Only images that land between 3.2 GHz and
Nyquist reach r, which for m = 8 means signal components below 400 MHz, and
the skew image is proportional to f. The same run prints the response of C to
each pattern:

.. list-table::
   :header-rows: 1

   * - m
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
   * - response of C, relative to m = 2
     - 0.44
     - 1
     - 0.71
     - 0.46
     - 0.26
     - 0.12
     - 0.030
     - 0.0068

The patterns m = 7 and 8 are nearly invisible, so the residual energy can
barely pull them in. A second effect is worse. For one pattern the gain image
and the skew image come from the same narrow band of signal frequencies, near
(15/32 - m/16) fs, and there they differ only by a factor j 2 pi f that is
nearly constant across the band. One complex combination of gain and skew per
pattern is seen and the other is not, so the residual energy, although
convex, is almost flat along a line where a gain error cancels a skew error.
The gain loop on B_k - B_0 then follows the skew error instead of the gain
error, and the two loops settle far from the injected values. The effect
comes from the width of the band above 3.2 GHz and not from H: the
17-sample design with a span of 32 and no decimation left 990 fs on seed 1 in
the model, against 869 fs for the chosen filter.

Model figures
-------------

The transaction model was run alone on the testbench's sub-ADC, noise and DTC
models, with offsets up to 20 LSB, gains up to 2 % and skews up to 2 ps
(lane 0 at +2 % and +2 ps, lane 6 at -2 % and -2 ps), DTC step errors up to
3 %, and noise as above, for 2^21 cycles from the reset configuration. The
residual is taken against the injected skews, less the DTC code times its
actual step and the digital coefficient, with the mean over the lanes
removed.

.. list-table::
   :header-rows: 1

   * - mode
     - command
     - residual skew (fs rms)
     - gain error (ppm rms)
   * - statistics (reset default)
     - ``make model-study MODEL_STUDY_ARGS="--seed=1"``
     - 769
     - 1987
   * - statistics (reset default)
     - ``make model-study MODEL_STUDY_ARGS="--seed=2"``
     - 642
     - 2251
   * - out-of-band
     - ``make model-study MODEL_STUDY_ARGS="--seed=1 --ctrl=0x0C2F"``
     - 869
     - 8130
   * - out-of-band
     - ``make model-study MODEL_STUDY_ARGS="--seed=2 --ctrl=0x0C2F"``
     - 877
     - 10009
   * - out-of-band, skews only, gain loop off, fixed step of 2^20
     - ``... --gain=0 --ctrl=0x0C2D --skew-step=0x1414 --skew-gear=0``
     - 661
     - 0

The target is 10 fs rms. In out-of-band mode with skews alone the patterns
m = 1 to 5 converge to between 8 and 35 fs within 2^21 cycles, and m = 7 and
8 keep their initial error. With gains as well, the gain error ends between
0.8 and 1 % rms, about as large as the injected mismatch, as described above. Slower
gears (GEAR_WINDOWS of 32 on both loops, final exponents of 16) did not
change the out-of-band figure by more than 10 %.

Under a drift of 1 fs per 2^16 cycles after the same acquisition the
out-of-band residual stayed at 873 fs
(``make model-study MODEL_STUDY_ARGS="--seed=1 --ctrl=0x0C2F --drift=1
--drift-cycles=2097152"``), against the target of 15 fs.

The top-level runs on the RTL are bit-exact with the model throughout and
give:

.. list-table::
   :header-rows: 1

   * - run
     - make target
     - figure
   * - ``oob_residual`` seed 2, out-of-band
     - ``make test-long``
     - 883 fs rms
   * - ``oob_residual`` seed 4, out-of-band
     - ``make test-long``
     - 985 fs rms
   * - ``oob_residual`` seed 3, statistics
     - ``make test-long``
     - 705 fs rms
   * - ``oob_drift`` seed 1, out-of-band
     - ``make test-long``
     - 861 fs rms worst under drift
   * - ``oob_residual`` seed 1, out-of-band, 200,000 cycles
     - ``make test``
     - 1249 fs falling to 928 fs rms

Statistics mode misses the target as well, by its own noise and by the false
skew of the variance-matching gain error, which is about 2000 ppm rms on this
input at the reset gears. Neither mode reaches the residual-skew or drift
target on band-limited noise, and both misses stand in the known-issues list
with the figures of the top-level runs.
