Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and later by a second reading of the plan. Each
finding below was worked as a concrete failing case. The table gives the case,
its severity, the fix, and the test or run that covers it. Tests run in
``make test`` unless ``make test-long`` is named.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - case
     - severity
     - fix
     - covered by
   * - With L_apply = 127 the strobe for a handover was due before the loop
       could decide it, because the gap after the last measured beat was too
       short for the pipeline, the statistics and the serial squaring
     - serious
     - a gap of at least 512 beats, and the readiness assertion in the loop
       checker (results complete by the decision cycle X - L_apply - 3)
     - ``handover_lapply127`` (handovers at L_apply = 127 with 4096-beat
       windows), ``review_stop_at_decision`` (handovers and trim-only code
       steps at L_apply = 127), the readiness assertion of the loop checker
   * - A large first skew step let the digital coefficient saturate, after
       which a handover moved the DTC with no digital counter-step
     - serious
     - c is clamped to its range after every update and commit, so T stays
       within q Q plus or minus the digital range
     - ``commit_skew_far``, ``handover_limits`` (lanes driven to +63 and -64
       with the skews reversing), ``skew_converge`` (acquisition from 2 ps),
       ``skew_large_step`` (start exponent 31)
   * - With lane 0 at +2 % gain and another lane at -2 %, the lane-0
       reference needed 4.08 % of a 3.125 % range
     - serious
     - the midrange of the sixteen gain integrators is subtracted after each
       update (and of the total skews once the skew loop is in)
     - ``cal_converge`` and ``spur_sweep`` with lane 0 at +2 % and a lane at
       -2 %
   * - A SYSREF realignment after commit-now left the commit waiting about
       2^40 samples with every loop frozen, and a reload value with low bits
       set broke the lane split
     - serious
     - a realignment cancels an unfired commit and restarts a stopped
       schedule, and the reload value's low four bits are ignored
     - ``sysref_commit``, ``review_cancel_restart`` (restart 1024 cycles after
       the realignment, a commit at N mod 16 = 11 after a reload with its low
       bits set)
   * - A commit at N = 1000 with L_apply = 10 fired one beat late, and an
       unaligned commit needed two events in flight
     - serious
     - comparators work on cycle numbers, and an unaligned commit lands on two
       consecutive beats with one event per lane
     - ``commit_lanes`` (every N mod 16, L_apply of 0, 1 and 127), ``make
       formal`` (every lane offset)
   * - A shadow write after firing landed digitally but missed the DTC
     - serious
     - a commit's contents are frozen at the end of the firing cycle, and a
       later write belongs to the next commit
     - ``commit_shadow_after_fire`` (offsets), ``review_dtc_after_fire`` (DTC
       and SKEW writes acting on F and F + 1)
   * - A commit of one setting after convergence reloaded every coefficient
       from stale shadows
     - serious
     - a dirty bit per shadow register, and only dirty registers land
     - ``commit_one_register``
   * - Trim-only hunted between two codes forever, each toggle a 50 fs step
     - serious
     - the trim-only bracket-and-hold rule
     - ``trim_settle`` (codes settle and are not strobed again over 40
       updates), ``trim_events``
   * - Gain error from variance matching read as about 100 fs of false skew
     - serious
     - out-of-band mode takes gain and skew from the residual correlations.
       Built, it does not converge either (see the later finding below)
     - ``oob_residual`` (``make test-long``, misses listed in the README)
   * - Trim-only cannot reach 10 fs rms or -78 dBFS with 50 fs steps
     - serious
     - midrange re-centering keeps the codes in range, and the misses are
       listed with their figures
     - ``skew_converge`` trim_only (15.1 fs rms, listed),
       ``spur_sweep_skew`` trim_only (-81.2 dBFS)
   * - Sustained overrange on one lane froze every lane
     - minor
     - lane-local freezing, with the statistics counting each sample's own
       flag
     - ``overrange_lane7``, ``overrange_lane0``
   * - A committed change of Q moved every lane's skew
     - minor
     - the trim keeps q and c, so a Q commit recomputes T
     - ``commit_skew_far`` (Q commit with no output step)
   * - d clipped above about 1.3 GHz at 16 bits
     - minor
     - d is 18 bits
     - ``skew_commit`` (full-scale 3.2 GHz tone with committed skews,
       bit-exact against the model)
   * - bdl_stats alone is near 100,000 cells
     - minor
     - layout unit by unit, with reduced sizes where a unit passes 40,000 cells
     - ``make synth`` cell counts per unit (bdl_stats is over budget, see the
       known issues)
   * - The guard band above 3.2 GHz is narrow for the residual filter
     - minor
     - the filter is designed in the model against the residual-skew target
       before its taps are frozen
     - ``make model-study`` and the residual filter study, ``oob_residual``

Findings from verification
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - case
     - severity
     - fix
     - covered by
   * - An arming access that started in the first cycle out of reset took
       its cycle number from a counter that had not started, so the commit
       landed one cycle before N
     - serious
     - an access starts at E_0 at the earliest, so its start pulse falls on
       cycle 0 or later
     - ``apb_first_access`` (NOW as the first access), ``a_start_valid`` in
       every run
   * - A lane stuck at a rail spread the lane means and powers, so the spread
       rules froze every lane, not only the stuck one
     - minor
     - lanes with an overrange sample are left out of the spreads
     - ``review_stuck_lane`` (lane 7 at +2047 while the other lanes
       converge), ``make unit-loop`` (random readout banks with overrange
       lanes)
   * - With the skew loop running from reset, gain errors of 2 % read as
       false skew in the MSD detector, and the coarse skew steps ran away
       before the gain loop settled (-66 dBFS spurs)
     - serious
     - the skew loop waits until the gain gear is final
     - ``review_skew_waits_gain`` (no total skew moves before the final gain
       gear), ``spur_sweep``, ``skew_converge``
   * - A tone 293 kHz from 3 fs/16 aliases to a slow sinusoid in every lane,
       and sign-LMS settled on a 3.5 % false gain pattern
     - serious
     - the mean-spread rule freezes the gain loop as well as the offset loop
     - ``gap_dither_slow_alias``

Second reading
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - case
     - severity
     - fix
     - covered by
   * - A commit armed 100 ms ahead stopped every loop for 45 million cycles,
       and a mistyped index stopped calibration for good
     - serious
     - windows keep running until 1024 cycles before firing, and CANCEL
       removes an armed commit
     - ``commit_far_future``, ``review_cancel_restart`` (a CANCEL after the
       stop restarts the schedule 1024 cycles later)
   * - The statistics-mode skew detector misses 10 fs on noise from reset
       defaults
     - serious
     - out-of-band mode was built for this, but misses the target further
       than statistics mode, so statistics mode stays the default
     - ``oob_residual`` seed 3 in statistics mode from reset defaults
       (``make test-long``, 705 fs rms, listed)
   * - A weak tone at a multiple of 450 MHz passed the mean-spread rule and
       the offset loop cancelled it
     - serious
     - FRZ_OFS_DELTA freezes offset when the lane mean differences jump once
       the gear is final
     - ``weak_tone_900``
   * - Trim-only lanes stopped with almost 1 ps of skew, because each lane's
       error compares it with its neighbours only
     - serious
     - in both variants, lane k's error is the running
       sum of D_i minus their mean for i = 1 to k
     - ``skew_bowed`` (both variants)
   * - A fixed gap put every window at the same ripple phase of some tones,
       giving a 0.096 % false gain pattern
     - serious
     - a pseudo-random gap of 512 to 1023 beats from a specified LFSR
     - ``gap_dither``, ``gap_dither_slow_alias``, ``gap_dither_alias_10``,
       ``gap_dither_alias_20``

Code review of the landed design
--------------------------------

The landed RTL was read against the plan, and the faults below were worked
as cases. Each fix keeps the latencies of 16 and 6 cycles.

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - case
     - severity
     - fix
     - covered by
   * - The corrector's skew error D_k - D_{k+1} measured 2 t_k - t_{k-1} -
       t_{k+1}, so a bowed residual profile had an error only at its bends
       (13.0 fs rms left after 600 windows, -77.6 dBFS spurs)
     - serious
     - the running-sum error of trim-only in both variants, formed serially
       and ready by the decision cycle with L_apply = 127 and the shortest
       gap
     - ``skew_converge`` (0.90 fs rms), ``skew_bowed``, ``spur_sweep_skew``
       (-98.8 dBFS), the readiness assertion in the loop checker,
       ``make unit-loop``
   * - The skew and acquisition tests programmed steps and gears, so the
       targets were not shown from reset defaults
     - serious
     - the reset gears were checked in the model (``make model-acquire``)
       and kept, and the acquisition tests now write no register
     - ``cal_converge``, ``skew_converge``, ``spur_sweep_skew``; on noise
       the target is missed (``oob_residual``, listed)
   * - ``dtc_update`` and ``dtc_code`` reached the pins through gates after
       the flops, so a glitch could load a DTC
     - serious
     - the strobe request is formed one cycle earlier and both ports are
       driven straight from flops
     - the values in ``commit_lanes`` (L_apply 0, 1 and 127),
       ``handover_*``, ``reset_midtraffic`` and the strobe assertion in the
       trim checker. No run in CI checks the flop drive itself
   * - A commit firing in the cycle of a handover strobe or decision would
       lose the strobe or the step
     - serious
     - none needed: the schedule stop 1024 cycles ahead of firing keeps them
       apart, as the specification now states under Commits
     - ``review_stop_at_decision`` (commits armed on and around the decision
       cycle with strobes in flight), with the assertions of the trim checker
   * - bdl_front and bdl_skewfir were past 40,000 cells with no reduced size
       for layout
     - minor
     - lane modules, so each unit can be laid out whole or as one lane
     - ``make pnr`` (bdl_front_lane and bdl_skewfir_lane)
   * - Each constant tap of bdl_skewfir was built as two partial products
       with a register rank between them
     - minor
     - pre-subtraction, signed-digit terms and one carry-save tree
     - ``make synth`` (bdl_skewfir from 173,093 to 87,344 cells, unit run),
       ``make unit-skewfir``, ``skew_commit``
   * - bdl_stats failed timing after synthesis on the window-load net into
       the overrange counters of all sixteen lanes
     - serious
     - the window controls are registered in every lane and accumulator
     - ``make synth``
   * - Flop blocks were enabled by a constant, and the statistics
       accumulators kept control state without reset
     - minor
     - plain ``else`` branches, and the accumulator control state is reset
     - ``make lint``, ``reset_midtraffic``

Findings from verification of the skew loop, trim and snapshot
--------------------------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - case
     - severity
     - fix
     - covered by
   * - Out-of-band mode does not reach the residual-skew target: lane
       patterns m = 7 and 8 put almost no image above 3.2 GHz, and for the
       other patterns the gain and skew images come from the same narrow band,
       so only one combination of gain and skew is seen and the gain loop
       follows the skew error (about 880 fs rms and 9000 ppm rms left)
     - serious
     - none in the filter, which a longer design does not change. Statistics
       mode stays the reset default, and the miss is listed
     - ``oob_residual``, ``oob_drift`` (``make test-long``), ``make
       model-study``
   * - A skew step of 2^31 let the total skew T pass 32 bits, and the RTL
       and the model re-centred different values
     - serious
     - T is 32 bits, saturated after the step and after the midrange, and
       the step is sent exactly
     - ``skew_large_step``
   * - The realignment status bit and its counter showed to a read one cycle
       later than specified
     - minor
     - the events reach the status one cycle earlier
     - ``snap_realign`` (STATUS on the next cycle), ``review_cancel_restart``
       (the counter on the next cycle)
   * - The snapshot registers as first placed overlapped event counters 8 and
       9
     - minor
     - the snapshot registers moved to 0x0E8 to 0x0FC
     - ``reg_reset_values``, ``reg_random``
   * - The reset fraction of c cancelled in the re-centering whenever the
       lanes moved both ways, so no test saw a wrong reset value
     - minor
     - a test in which lanes 1 to 15 all step one way with a leak
     - ``mutants_skew_fraction_lane0``
   * - In trim-only a calibration restart steps every lane once toward its
       other code and back, and a noisy sign reversal during a seek can leave
       a lane one code from its best
     - minor
     - none yet, listed in the README
     - ``trim_events``

Review of the out-of-band solver
--------------------------------

The per-pattern out-of-band solver replaces the lane-wise out-of-band loops.
Its plan was reviewed in the same way before any work on it. The fixes below
were first measured in the transaction model (see the residual filter note)
and are now built in the RTL, where the top-level tests compare every beat
with the model. The open ones are in the README known issues.

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - case
     - severity
     - fix
     - covered by
   * - After the (-1)^n shift, a moving sum of length R decimated by R folds
       the bands around multiples of fs/R onto the guard band at -29, -22
       and -16 dB for R = 2, 4 and 8, which alone leaves pattern 8 at 36 to
       153 fs after 2^21 cycles
     - serious
     - G is a 193-tap modulated low-pass evaluated at full rate at each
       instant used, with no decimated stage, and H = G * G stays below
       -55 dB under 3.2 GHz (-59.8 dB worst)
     - ``make model-study MODEL_STUDY_ARGS="--filter"``, which fails on a
       missed budget, and ``solver_residual`` and ``solver_drift`` (long)
   * - With one lane held 300 fs short at a code limit, the pattern
       transform pulled lanes 1, 9 and 13 to 280 to 293 fs and the others to
       133 fs rms
     - serious
     - the loop keeps the correction it wants beyond a clamp and applies the
       held part in the statistics path, or removes it through the moments.
       An overrange in any lane freezes gain and skew of every lane. Neither
       form passes the held-lane run (140 to 170 fs with the statistics'
       own differentiator), and a spread of +-4 ps ends at 77.89 fs even with
       no lane held
     - open, listed in the known issues. ``solver_held_lane`` (long) and
       ``solver_overrange``
   * - In trim-only the DTC residual reached the solver with no noise, so the
       signs never reversed and the codes changed 127 to 155 times in 1,000
       windows
     - serious
     - the trim-only statistics path applies c_k = T_k - q_k Q to its own d,
       off the output path, and the code follows T_k by the window rule
     - ``solver_trim_noise`` and ``solver_trim_tone`` (long), which count
       code changes after convergence
   * - Moments from one window of sparse samples could not steer pattern 1,
       whose det(M_1) is about 0.001 of P0 P2, and convergence took about
       1,000 windows
     - serious
     - a leaky average of the moments with a time constant of 64 windows,
       cleared by a restart or a mode change, and fallback for the first 8
       windows after a clear
     - ``solver_residual`` (long, seeds 1 to 3, windows to 10 fs reported)
       and the model's runs on nine seeds. Seeds 4 and 8 missed until the
       statistics took a 33-tap differentiator of their own, which the
       residual filter note explains. Trim-only stalled on seed 2 with the
       skew filter's 15-tap d and takes the 33-tap one as well
   * - The solver's work did not fit a 512-beat gap at L_apply = 127 on one
       multiplier
     - minor
     - two multipliers, and the solve starts on the bank copy, beside the
       in-band evaluation. It ends 257 cycles after the copy, 47 cycles
       ahead of the decision at L_apply = 127 and a 512-beat gap
     - the readiness assertion in every run, ``solver_readiness``, and the
       margin computed by ``unit-loop``
   * - B_k taken from r at decimated instants was not the gradient that the
       moments describe, because the instants fell on two lanes only
     - minor
     - B_k and C_k are sums of u u_k and u v_k over instants that weight
       every phase of the beat equally, so they are the exact gradient of
       the energy whose Hessian the moments sample
     - the model's gradient check (``--check=20``): 3.6e-4 against a
       finite-difference gradient, 3.8 % for the moment prediction
   * - A signal between 3.2 GHz and Nyquist passes G and is taken for
       mismatch images. On a -1 dBFS tone at 3.55 GHz, patterns 1 to 7
       passed the pattern tests and the gain error grew from 12078 to 17838
       ppm rms in the model
     - serious
     - FRZ_GUARD freezes gain and skew in the solver modes when the energy of
       u exceeds the total AC power (a ratio of about 31 on that tone, 2.2 at
       3.25 GHz and at most 0.011 from the largest mismatch images)
     - ``solver_nyquist``, ``freeze_nyquist``
   * - With the reset gears and P2_SHIFT = 12, hybrid mode on a tone let
       pattern 1 pass its tests on the tone's own images and walk away (1970
       fs on seed 2, spurs at -36.1 dBFS)
     - serious
     - P2_SHIFT = 10 at reset, which keeps every tone case within target in
       the model. On the nine seeds of the model's noise study one seed ends at
       10.76 fs
     - ``skew_converge``, ``spur_sweep_skew`` and ``model-acquire`` tone runs.
       The noise misses are in the known issues

Findings from verification of the solver
----------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - case
     - severity
     - fix
     - covered by
   * - In hybrid mode on one -1 dBFS tone at 100.1, 799.9 or 1000.1 MHz,
       the tone's mismatch images gave some patterns full-rank moments
       (FALLBACK 0x060 at 100.1 MHz). The solved patterns stepped on the
       images and walked gain and skew away, to -51.3, -39.1 and -35.2
       dBFS after 1,400 windows in the model
     - serious
     - a band test common to all patterns. Every pattern's averaged P0 must
       hold at least 2^-7 of the sum over the patterns, or every pattern
       falls back. In the model the noise of the residual-skew runs leaves
       at least 0.052 of the sum in every band, and on these tones the
       patterns that hold only images reach at most 3.3e-4
     - ``solver_tone_fallback`` (three tones, both variants), the band
       cases of ``unit-loop-solver`` and ``unit-solver``, the model
       self-test
   * - In hybrid mode on four coherent tones at 209.9, 1129.9, 1990.0 and
       2870.0 MHz, each at -13.3 dBFS, every band held more than 2^-7 of the
       P0 sum, so the band test passed. Patterns 5 to 8 passed their
       determinant tests from window 8, on bands that each held one tone
       and were made full-rank by the mismatch images. Their sign steps
       followed the other patterns' errors, and the gain error rose from
       6,869 to about 16,900 ppm rms within 48 windows in both variants,
       with the skew error up by up to 75 % and the worst spur 5 to 9 dB above
       statistics-only mode on the same input
     - serious
     - a resolution test common to all patterns. Pattern m is resolved when
       det >= (p0 p2) >>> max(0, DET_SHIFT - R[m]), with R[m] from 2 to 12,
       which puts every threshold about two bits under what white noise
       below 3.2 GHz gives that pattern, and a pattern is solved only when
       every pattern is resolved. With the thresholds applied per pattern
       instead, pattern 1, whose band reaches past 3.2 GHz where the input
       leaves only images, still solved on 2 of 48 four- to six-tone inputs
       in the model and walked off. In common, none of 96 such inputs and
       none of 48 with seven to ten tones solved. The single threshold let
       28 of another 48 four- to six-tone inputs and 28 of the same 48
       seven- to ten-tone inputs walk off. The model's noise runs are
       unchanged. This common test was replaced by the one of the next
       row, which keeps patterns 1 to 7 of these four tones out of the
       solve on their own
     - ``solver_few_tones`` (four and six tones, both variants, against a
       statistics-only run of the model on the same input), the resolution
       cases of ``unit-loop-solver`` and ``unit-solver``, the model
       self-test, ``solver_residual`` and ``solver_drift`` (``make
       test-long``). The few-tone sweeps ran ``make model-study`` with
       ``--tones`` from a temporary script that is not in the tree. The
       eight-tone case runs in ``solver_few_tones``
   * - The common resolution test failed three inputs. A -10 dBFS tone at
       1300.0 MHz over noise flat to 3.0 GHz dominated the band of pattern
       5, whose det / (p0 p2) fell to 1.8e-3 against its threshold of 2^-8,
       so every pattern fell back and no skew moved in 40 windows, although
       the noise alone resolves every pattern (``solver_mixed`` went from
       31.89 to 145.84 fs rms). Noise that stops at 3.0 GHz left pattern 1
       with input from 2.75 to 3.0 GHz only, yet det / (p0 p2) read 2.3e-3,
       every pattern was solved and the gain error rose from 4,208 to 8,963
       ppm rms between windows 12 and 37. Eight tones with one tone in
       pattern 1's band solved pattern 1 and walked gain off
     - serious
     - each pattern's own resolution test, det >= (p2 sigma_m) >>>
       max(0, DET_SHIFT - R[m]), where det / p2 is the gain-regressor power
       that the skew regressor does not explain and sigma_m the P0 sum over
       the bands with each term capped at an eighth of it. The P2 test
       takes the same capped sum. det / (p0 p2) rises when a band narrows,
       while det / (p2 sigma_m) falls with the band's power, and the caps
       keep a strong tone from raising the bar of the bands it does not
       hold. The common test on det / (p0 p2) stays, with its threshold
       lowered to 2^-11 (2^-12 for pattern 1), see the next row. In the
       model the tone over noise ends at 8.72 and 9.45 fs rms after 400
       windows with every pattern solved, ``solver_mixed``'s input at 9.81
       fs, the 3.0 GHz noise with pattern 1 alone falling back and the gain
       error at 180 to 215 ppm, and the eight tones with pattern 1 alone
       falling back and the gain error falling from 4,800 to 412 ppm.
       Pattern 1 at 3.0 GHz stays at 309 to 507 fs, so the residual-skew
       target needs input up to 3.2 GHz, which the interface specification
       states
     - ``solver_tone_noise`` and ``solver_noise_edge`` (both variants),
       ``solver_few_tones`` (three tone sets), ``solver_mixed``,
       ``solver_residual`` and ``solver_drift`` at noise edges of 3.0, 3.1
       and 3.2 GHz (``make test-long``), the resolution cases of
       ``unit-loop-solver`` and ``unit-solver``, the model self-test
   * - Review of that fix, with the resolution test alone and no common
       test. A tone at 3.0 GHz, -17 dBFS, over noise of 250 LSB rms left
       every pattern solved, because the tone adds a rank-one term and the
       caps hide its power, and its images walked the skew error from
       1,145 to 1,682 fs rms and gain to 1.98 % in 250 windows (-12 dBFS at
       3.0 GHz: 2,358 fs; -9 dBFS at 2.9 GHz: 2,175 fs; 2.6 GHz: a rise to
       1,324 fs before it fell). Four tones one per pair of bands left
       pattern 8 alone solved, whose steps advanced the shared skew gear
       while the other patterns waited for the gain gear, and ended at 478
       fs against 5.9 fs with every pattern falling back
     - serious
     - the conditioning test, common to all patterns: det >= (p0 p2) >>>
       max(0, DET_SHIFT - Q[m]), 2^-11 at reset and 2^-12 for pattern 1.
       A tone strong enough to pull every pattern takes its band below it,
       while the 1.3 GHz tone of the row above leaves pattern 5 at 2^-9.2.
       In the model every one of these inputs now falls back and ends at
       5 to 438 fs, and the runs of the row above are unchanged
     - the conditioning cases of ``unit-loop-solver`` and ``unit-solver``,
       the model self-test, ``solver_few_tones`` (four tones). The tones
       near 3 GHz were run in ``make model-study`` only
   * - The same review found that the text claimed a band without input
       makes its pattern alone fall back (noise that stops at 2.9 GHz
       leaves pattern 1's band below 2^-7 and every pattern falls back),
       gave pattern 1's margin on one tone as 1.3 bits (0.8 on other
       sets), and described the noise by its stop edge alone. On noise of
       30 LSB rms, no pattern falls back and the residual ends at 226 fs
       rms (60 LSB: 49 fs, 100 LSB: 21 fs), as before the change
     - minor
     - the interface specification's wording and figures were corrected.
       The low-level case has no fix and is listed in the known issues
     - ``make model-study`` (``--edge=2.9``, ``--noise=30``)
   * - With L_APPLY at 40, a write of 100 acting on X - 43 left the strobe of
       a handover at E_{X-40}, so the DTC applied the code at X + 60 while c
       changed at X, and analog and digital skew differed by one DTC step
       for 60 beats. A write a few cycles before the decision moved the
       decision itself
     - serious
     - an L_APPLY write is refused from 132 cycles before the landing of an
       update or restart reload up to the landing, which covers the
       earliest decision under any value. Bound assertions check that every
       strobe leads its landing by the L_apply in effect there, and that
       L_APPLY holds for 132 cycles before every landing
     - ``lapply_near_landing`` (ten write offsets around one landing, both
       variants), the model self-test
   * - The layout flow elaborated every unit as the corrector with default
       parameters, so neither trim-only's units (bdl_trim with
       bdl_trim_seek, the 15-tap statistics differentiator) nor the
       corrector's 33-tap regressor lane were laid out
     - serious
     - ``syn/syn.mk`` lists the layouts per variant and passes each unit the
       parameters of its instance. A unit that is the same in both variants
       is laid out once
     - ``make pnr``, whose table in the README names the variant and the
       size of every row
   * - Port delays were taken from the ideal edge, while every unit is laid
       out alone on its own clock tree. The minimum input delay ignored the
       unit's own insertion delay, and the output hold checks assumed a
       receiving clock no later than a bound of 111 ps, which the trees of
       eight of the twelve routed layouts exceeded (117.5 to 153.2 ps).
       bdl_snap stopped in CTS at the resizer's buffer limit, with hold into
       the read_beat flops, which the input port regs_snap_read_beat loads,
       at -138.4 ps
     - serious
     - every port delay is given against the clock of one flop of the unit
       (the first flop cell by name), so the unit's insertion delay cancels.
       Inputs have a minimum delay of 0 and outputs of -2.5 % of the period
       (-56 ps), the skew the chip's tree must keep between the reference
       flops of all units. The route report checks that every data port has
       one minimum and one maximum delay of that budget from the reference
       flop, and prints the clock insertion and the reference arrival in
       place of the bound
     - ``make pnr``, with the layouts re-run under these constraints (the
       README lists those not run). No run checks the skew between units,
       which is listed in the known issues
