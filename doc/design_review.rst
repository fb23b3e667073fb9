Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and later by a second reading of the plan. Each
finding below was worked as a concrete failing case. The table gives the case,
its severity, the fix, and the test or run that covers it. A test named as
planned belongs to the skew loop, the trim handover or the snapshot buffer,
which are not built yet (see the known issues in the README).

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
     - ``commit_lanes`` with L_apply = 127, ``handover_lapply127`` (handovers
       at L_apply = 127 with 4096-beat windows), with the readiness assertion
       on
   * - A large first skew step let the digital coefficient saturate, after
       which a handover moved the DTC with no digital counter-step
     - serious
     - c is clamped to its range after every update and commit, so T stays
       within q Q plus or minus the digital range
     - ``commit_skew_far``, ``handover_limits`` (lanes driven to +63 and -64
       with the skews reversing), ``skew_converge`` (acquisition from 2 ps)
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
     - ``sysref_commit``
   * - A commit at N = 1000 with L_apply = 10 fired one beat late, and an
       unaligned commit needed two events in flight
     - serious
     - comparators work on cycle numbers, and an unaligned commit lands on two
       consecutive beats with one event per lane
     - ``commit_lanes`` (every N mod 16, L_apply of 0, 1 and 127); planned:
       the formal proof over all lane offsets
   * - A shadow write after firing landed digitally but missed the DTC
     - serious
     - a commit's contents are frozen at the end of the firing cycle, and a
       later write belongs to the next commit
     - ``commit_shadow_after_fire``
   * - A commit of one setting after convergence reloaded every coefficient
       from stale shadows
     - serious
     - a dirty bit per shadow register, and only dirty registers land
     - ``commit_one_register``
   * - Trim-only hunted between two codes forever, each toggle a 50 fs step
     - serious
     - the trim-only bracket-and-hold rule
     - planned: trim-only on a stationary tone between two codes
   * - Gain error from variance matching read as about 100 fs of false skew
     - serious
     - out-of-band mode takes gain and skew from the residual correlations
     - planned: residual skew on noise with injected gains
   * - Trim-only cannot reach 10 fs rms or -78 dBFS with 50 fs steps
     - serious
     - midrange re-centering keeps the codes in range, and the misses are
       listed with their figures
     - planned: trim-only residual-skew and spur runs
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
     - planned: the model's residual-skew run on noise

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
     - that start cycle is taken as cycle -1
     - ``make formal`` (``prove_early_start``)
   * - A lane stuck at a rail spread the lane means and powers, so the spread
       rules froze every lane, not only the stuck one
     - minor
     - lanes with an overrange sample are left out of the spreads
     - ``unit-loop`` (random readout banks with overrange lanes)
   * - With the skew loop running from reset, gain errors of 2 % read as
       false skew in the MSD detector, and the coarse skew steps ran away
       before the gain loop settled (-66 dBFS spurs)
     - serious
     - the skew loop waits until the gain gear is final
     - ``spur_sweep``, ``skew_converge``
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
     - ``commit_far_future``
   * - The statistics-mode skew detector misses 10 fs on noise from reset
       defaults
     - serious
     - planned with the skew loop: out-of-band mode as the corrector's reset
       default
     - planned: residual skew on noise from reset defaults without mode writes
   * - A weak tone at a multiple of 450 MHz passed the mean-spread rule and
       the offset loop cancelled it
     - serious
     - FRZ_OFS_DELTA freezes offset when the lane mean differences jump once
       the gear is final
     - ``weak_tone_900``
   * - Trim-only lanes stopped with almost 1 ps of skew, because each lane's
       error compares it with its neighbours only
     - serious
     - planned with the skew loop: in trim-only, lane k's error is the running
       sum of D_i minus their mean for i = 1 to k
     - planned: trim-only with a bowed skew profile
   * - A fixed gap put every window at the same ripple phase of some tones,
       giving a 0.096 % false gain pattern
     - serious
     - a pseudo-random gap of 512 to 1023 beats from a specified LFSR
     - ``gap_dither``, ``gap_dither_slow_alias``, ``gap_dither_alias_10``,
       ``gap_dither_alias_20``
