Test plan
=========

Every top-level test drives the sixteen sub-ADC models and the APB port from a
fixed seed and compares each output beat, the DTC port and every APB response
with the transaction model, which is written from the interface specification.
The bound checkers run in every test, and a failed assertion fails the test.
Tests run on both variants unless a variant is named. The suite is listed in
``dv/tb/suite.txt``, and ``make test`` runs it.

Tests in the suite
------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - test
     - what it shows
   * - ``passthrough``
     - zero coefficients give output = code x 16 at exactly 16 and 6 cycles,
       checked independently of the model after every reset and realignment
   * - ``reg_reset_values``, ``reg_random``
     - reset values, every mapped and some unmapped addresses, byte strobes,
       wait states, errors and the high-word latch
   * - ``reset_midtraffic``
     - hardware reset in mid-traffic and an access in the first cycle after
       it, from random initial state
   * - ``cal_restart``
     - calibration restart alone and in mid-traffic, with an access in the
       first cycle after it
   * - ``commit_lanes``
     - commits at every N mod 16 with L_apply of 0, 1 and 127
   * - ``commit_shadow_after_fire``
     - a shadow write acting after the firing cycle goes to the next commit
   * - ``commit_refused``
     - every refusal rule, commit-now and cancel
   * - ``commit_far_future``
     - calibration goes on while a commit waits, until its stop point
   * - ``commit_one_register``
     - a one-register commit after convergence moves no coefficient
   * - ``sysref_commit``
     - SYSREF in every mode, jumps both ways, a reload with its low bits set,
       and realignments with a commit armed
   * - ``apb_realign_reads``
     - TB_COUNT, SYSREF_CAPT, STATUS and COMMIT_CTRL read on a realigning
       cycle and the two after it, with a commit armed. Only the read acting
       two cycles after the realignment sees it
   * - ``apb_back_to_back``
     - a write and a read of the same register back to back for every kind
       of writable register, back-to-back reads with their wait states, and
       LO and HI reads of one value while the counter crosses 2^32
   * - ``apb_irq``
     - ``irq`` at every edge against STATUS AND IRQ_EN two cycles back, for
       enable writes, clears, access errors, realignments and a set that
       meets a clear
   * - ``apb_commit_after_realign``
     - ARM and NOW one to five cycles after a realignment: cancelled as they
       arm on the first cycle (NOW still writes COMMIT_N), refused on the
       next three, armed on the fifth
   * - ``apb_first_access``
     - the first access after a reset in mid-traffic for every wait-state
       class, started on E_0 or in its setup phase during reset
   * - ``apb_window_end``
     - statistics and snapshot reads with their wait states on the last
       beat of a window and through the copy into the readout bank
   * - ``freeze_fs32``, ``freeze_zero``
     - tones at multiples of fs/32 and zero input freeze the loops, with the
       freeze counters and status
   * - ``freeze_nyquist``
     - a tone 20 MHz below Nyquist sets FRZ_SENS on every window and holds
       the skew loop, which then moves on a tone at 1.3 GHz
   * - ``overrange_lane7``, ``overrange_lane0``
     - sustained overrange freezes its own lane, or every lane for lane 0
   * - ``cal_converge``
     - offset and gain acquisition from 20 LSB and 2 %, with lane 0 at +2 %
       and lane 9 at -2 %, from the reset configuration with no register
       write
   * - ``solver_readback``
     - CAL_CTRL, SOLVER_CFG and SOLVER_STATUS reset values, the SOLVER_CFG
       shadow, its dirty bit and its unused bits, MODE read back in every
       mode, and the solver sums OOB_B and OOB_C in every mode
   * - ``solver_mode_commit``
     - MODE changed by commits, with the warm-up and the fallback mask in
       SOLVER_STATUS after each
   * - ``solver_residual``, ``solver_drift``, ``solver_mixed``,
       ``solver_held_lane``
     - residual skew and drift on noise band-limited to 3.2 GHz from the
       reset configuration, with a tone added, and with one lane past the
       code range. The first three take other noise edges (``+edge``)
   * - ``solver_tone_noise``, ``solver_noise_edge``
     - the skew error halves within 40 windows on a tone over noise, and
       neither error grows on noise that stops at 3.0 GHz
   * - ``solver_overrange``, ``solver_zero``, ``solver_nyquist``,
       ``solver_fs32``
     - freezes and fallback of the solver on overrange, zero input and tones
   * - ``solver_trim_tone``, ``solver_trim_noise``
     - trim-only codes hold once T has settled between two codes
   * - ``solver_readiness``
     - the solve and the trim commands in the shortest gap at L_apply = 127
   * - ``spur_sweep`` (long)
     - offsets and gains injected, acquisition gears committed, and the
       loops converged on one of the eight sweep tones (``+tone``). The spurs
       of that tone are checked against -78 dBFS and the analytic bound once
       the skew gear has reached its final step
   * - ``spur_open_loop``
     - measured spurs of an uncorrected mismatch match the prediction
   * - ``skew_commit``
     - committed DTC codes and skew coefficients remove an injected skew, and
       a full-scale 3.2 GHz tone is bit-exact against the model
   * - ``weak_tone_900``
     - a weak tone at 900 MHz is not cancelled by the offset loop
   * - ``gap_dither`` and the ``gap_dither_*alias*`` tests
     - tones not coherent with the windows leave no false gain pattern
   * - ``soak``
     - random traffic, tones and register activity for a long run
   * - ``acc_saturation`` (long)
     - MSD saturation at 2^24-beat windows, with its flag and freeze
   * - ``skew_converge``
     - skew acquisition from the reset configuration on a -1 dBFS tone
       from 2 ps (lane 0 at +2 ps, lane 6 at -2 ps) with offsets, gains and
       DTC step errors, to under 10 fs rms
   * - ``spur_sweep_skew`` (long)
     - offsets, gains and skews at their limits, converged from the reset
       configuration on one of the eight sweep tones (``+tone``). Every
       pattern must fall back, and the spurs of that tone are checked against
       -78 dBFS and the analytic bound
   * - ``skew_bowed``
     - the bowed profile t_k = 20 k (16 - k) fs, to under 10 fs rms in the
       corrector and every lane within one DTC step of lane 0 in trim-only
   * - ``skew_large_step`` (corrector)
     - acquisition from 2 ps with a start exponent of 31 in statistics-only
       mode, with every update checked against the harness
   * - ``trim_settle`` (trim-only)
     - a stationary tone with every lane between two codes, where each code
       settles on the nearer one and then stays
   * - ``trim_events`` (trim-only)
     - a committed DTC code walks back one code an update, and calibration
       restart keeps every code and strobes nothing
   * - ``handover_drift``
     - handovers on a 3.2 GHz tone under skew drift, each with q Q + c held
       and no output step, in statistics-only mode and (with
       ``+mode=hybrid``) in hybrid mode
   * - ``handover_lapply127``
     - the same at L_apply = 127 with 4096-beat windows, in both modes
   * - ``lapply_near_landing``
     - L_APPLY raised from 40 to 100 by a write acting 133, 132, 131, 106,
       48, 43, 42, 3, 0 and -1 cycles before a handover lands, with every
       strobe checked against the L_apply in effect
   * - ``handover_limits``
     - a lane driven past code +63, held there with c clamped, and brought
       back through zero to -64 as the drift reverses
   * - ``commit_skew_far``
     - a committed total skew far from its code, walked back by handovers,
       and a Q commit that moves neither q nor c
   * - ``mutants_ofs_limit``, ``mutants_gain_limit``
     - an offset and a gain mismatch beyond the coefficient range saturate
       their integrators and set INT_LIMIT
   * - ``mutants_wide_mean``
     - window sums above 2^34, which use the top limb of the squarer
   * - ``mutants_skew_fraction``
     - skew steps below one coefficient LSB with a skew leak, bit-exact
       against the model
   * - ``mutants_skew_fraction_lane0``
     - a first skew update with a leak in which lanes 1 to 15 all step one
       way and lane 0 stays, so the reset fraction of c shows in every c
   * - ``review_cancel_restart``
     - a CANCEL and a realignment each cancel a commit that has stopped the
       schedule, and the next window starts exactly 1024 cycles later. The
       REALIGN counter is read on the cycle after the realignment, and a
       commit at N mod 16 = 11 after a reload with its low bits set changes
       each lane's output exactly on its landing beat
   * - ``review_dtc_after_fire``
     - a DTC write acting on F is strobed L_apply ahead of its lane's landing
       beat, and DTC and SKEW writes acting on F + 1 keep their dirty bits
       and go out with the next commit, with q and c read back
   * - ``review_stuck_lane``
     - a lane stuck at +2047 with its overrange flag freezes only its own
       loops, and the other lanes converge to 0.25 LSB and 200 ppm
   * - ``review_skew_waits_gain``
     - with gain gears that are final after four windows, no total skew or
       DTC code moves before the fifth window, and the skew loop moves on it
   * - ``review_stop_at_decision``
     - the schedule stopped by commit-now, by an armed commit's stop point
       and by CAL_RESTART on the decision cycle of an update, one cycle
       before it and just before the landing, with L_apply of 0, 5, 40 and
       127. The update lands with its strobes when X - s <= L_apply + 3 and
       is otherwise dropped and counted, the schedule restarts where the stop
       says, and every undisturbed window starts where the gap LFSR puts it
   * - ``review_restart_at_decision``
     - the same with CAL_RESTART acting on the decision cycle itself
   * - ``cover_restart_pending``, ``cover_restart_on_decision``
     - a second CAL_RESTART acting one cycle before the decision cycle of
       the first restart's reload drops it and counts the drop, and one
       acting on that cycle lets it land on t + 1024. The schedule starts
       again 1024 cycles after the second restart
   * - ``cover_first_access_commit``
     - COMMIT_CTRL as the first access after a reset in mid-traffic, in its
       setup phase on the last synchronizer edge: ARM is refused because
       COMMIT_N is zero, and NOW arms at 16 (1036) and lands there
   * - ``cover_leak``
     - offset and gain leak shifts of 6 and 10 in statistics-only mode. With
       every lane alike the first window only leaks lanes 1 to 15, and the
       coefficients are checked against a calculation of the leak and the
       gain midrange. Twenty windows of acquisition with the same leaks
       follow. With ``+mode=hybrid`` (seed 2) the same checks apply to the
       solver, which leaks its wanted gains by the same rule
   * - ``cover_trim_hold_zero`` (trim-only)
     - with TRIM_HOLD = 0 a held lane whose skew moves by 1.5 steps leaves
       hold on the first counting window and settles on its new code
   * - ``cover_run_saturation`` (trim-only)
     - a lane held at code +63 with its skew far past the range: every step
       from the fourth counting window on is refused with TRIM_LIMIT, on
       every window to the 275th, so the run count saturates at 255
   * - ``cover_commit_around_fire``
     - with L_apply = 127, ARM between firing and landing is refused and
       CANCEL does nothing. With nothing pending, ARM acting one cycle after
       a realignment completes without PSLVERR and its commit is cancelled,
       ARM acting two to four cycles after it is refused, and ARM acting five
       cycles after it is taken
   * - ``cover_sysref_modes``
     - SYSREF edges in mode 3 and in one-shot mode after ARM has cleared
       capture the index of their cycle and do not realign
   * - ``cover_trim_recentre`` (trim-only)
     - a lane walking down twenty codes re-centres the codes upward, and with
       TRIM_HOLD = 2 a held lane leaves hold after two counting windows
   * - ``cover_trim_limits`` (trim-only)
     - lanes 3.5 ps either side walk to codes +63 and -64, where their next
       steps are refused with TRIM_LIMIT
   * - ``cover_restart_clamp``
     - committed totals of 100,000 and -200,000 with code 0 clamp c, and a
       calibration restart recomputes c, clamps it again and sets INT_LIMIT
   * - ``cover_skew_saturation`` (corrector)
     - a lane committed to code 63 and the largest total, still late, so a
       skew step of 2^31 saturates T and c stays clamped at 32767
   * - ``cover_gain_saturation``
     - gains committed to both ends of the range that the loop drives
       further out in statistics-only mode, so the integrators and then the
       gain midrange saturate. With ``+mode=hybrid`` (seed 2) the solver
       drives them, and the applied gains must saturate at the same ends
   * - ``cover_load_saturation``
     - hybrid mode with GAIN_EN clear and the skew gear held at 2^30, so
       the wanted totals run past 32 bits within a few solves and the loop
       saturates the totals it loads. INT_LIMIT must be set by the first two solves, and on each
       of the next 24 updates every lane held in SOLVER_STATUS must have its
       c within Q of a clamp limit

Skew loop and handover
----------------------

The skew tests compare every beat, strobe and APB response with the model,
as every other test does. On top of that they
check the trim against the harness after every update, because the harness
knows the injected skews, the DTC codes in effect and their step errors:

- the code read back in ACT_TRIM is the code the DTC model holds, and
  ACT_SKEW reads q Q + c
- the residual of lane k is its injected skew, less its DTC code times the
  actual step, less c x 33.1 as in the corrector, with the mean over the
  lanes removed

At every handover we check that the code moved by one, that the strobe came
exactly L_apply cycles ahead of the update beat, and that q Q + c moved by no
more than the update itself can move it. The update adds a step s_k to every
lane and subtracts the new midrange, which lies between the smallest and the
largest s_k, so the bound is the largest difference between two lanes' steps
plus 2 units for the floors:

- statistics-only mode: two loop steps, because s_k is -1, 0 or +1 step
  and lane 0 does not move
- hybrid mode: s_k comes from the inverse transform of the pattern signs,
  and the worst pair of lanes (0 and 1) can differ by the sum over m of
  abs(C[mi] - C[mj]) + abs(S[mi] - S[mj]), which is 229824 / 16384 = 14.03
  steps (900 units at the final exponent of 18)

A handover that left c uncompensated would move q Q + c by Q = 1510 units,
above both bounds. We also
compute, independently of the model, the corrected tone that the lane would
give if its state before the handover had held. A sine, cosine and constant
are fitted to the output error against it over the 512 beats on each side of
the update beat, and the change between the two fits is the output step,
which must stay under 1 LSB.

The drift in ``handover_drift`` and ``handover_lapply127`` is 16 fs per 2^16
cycles, sixteen times the specified rate, so that a short run sees several
handovers. The long run of ``handover_drift`` uses the specified rate.

``lapply_near_landing`` commits CAL_CTRL = 0x0C28 (TRIM_EN, hybrid mode,
WIN_LOG2 12, every loop off), TRIM_WIN = 900 and a SKEW of 5000 on lane 3
with its code at 0, so lane 3 hands over on each of the next three updates.
With L_APPLY at 40 a second write of 100 then acts on X - d, where X is the
landing of the first update after the commit. X is computed from the window
schedule, which restarts on the cycle after the commit lands with the gap
LFSR at its reset state, and the landings are checked against it. The suite
runs each offset d on its own with ``+offset=d``, and without it the test
runs every offset in turn, each from reset. The write must be refused for d
from 0 to 132 and accepted for 133 and -1, and APB_ERR and the L_APPLY
read-back must agree. At d = 43 the write acts on the decision cycle of
L_apply = 40, at 48 five cycles ahead of it, and at 106 three cycles ahead
of the decision cycle that L_apply = 100 would give. Independently of the
model we check that lane 3 is strobed exactly twice, with codes 1 and 2,
each exactly the L_apply in effect at the strobe ahead of the update beat
that lands its c, that the harness DTC switches on that beat, and that
ACT_TRIM reads q 1 and 2 with c reduced by Q each time and ACT_SKEW held at
5000.

In ``handover_limits`` lane 4 is injected at +6 ps and lane 12 at -6 ps, and
the two then swap at 1240 fs per 2^16 cycles, which is faster than one code
per update. The midrange settles with max T equal to -min T, and because
63 Q + 32767 is the smaller of the two limits only the lane at +63 ends with
its c clamped. The lane at -64 holds abs(c) above TRIM_WIN and sets
TRIM_LIMIT. The fixed step of 2048 units is larger than 2 TRIM_WIN - Q, so
lanes near a threshold hand over back and forth on most updates.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - test
     - skew gears (WIN_LOG2, START/FINAL_EXP, GEAR_WINDOWS)
     - figures
   * - ``skew_converge``, ``spur_sweep_skew``, ``skew_bowed``
     - reset values (12, 22/15, 32), ``skew_bowed`` in statistics-only mode
       with GAIN_EN clear
     - ``skew_rms_fs``, ``skew_peak_fs``, ``skew_windows`` (first update
       after which the residual stayed under 10 fs), ``worst_spur_dbfs``,
       ``target_miss``, ``worst_against_lane0_fs``
   * - ``skew_large_step``
     - 12, 31/12, 8, statistics-only mode
     - ``handovers``, ``worst_abs_c``, ``skew_rms_fs``
   * - ``handover_drift``, ``handover_lapply127``
     - 12, 22/18, 8, statistics-only or hybrid mode
     - ``handovers``, ``handover_jump_lsb``, ``handover_total_units``,
       ``handover_bound_units``,
       ``handover_physical_fs``, ``drift_rms_fs`` (worst over the drift),
       ``drift_final_rms_fs``
   * - ``handover_limits``
     - 12, 23/23, 0
     - ``limit_updates``, ``return_updates``
   * - ``commit_skew_far``
     - reset values
     - ``far_handovers``, ``q_commit_jump_lsb``
   * - ``trim_settle``, ``trim_events``
     - reset values, statistics-only mode with GAIN_EN clear
     - ``last_move_window``, ``worst_against_lane0_fs``, ``held_windows``,
       ``commit_return_updates``, ``restart_strobes``

A spur above its analytic bound fails the test, and so does a spur above
-78 dBFS. The target miss is checked last and its message names the tone
(``spur target miss on the 3199.8 MHz tone``), so that a listed miss can
excuse only that tone.

The skew error of lane k is the running sum of the MSD deviations from
lane 1 to lane k, which is proportional to the skew of lane k against
lane 0. Every lane therefore sees its own error, and a 2 ps acquisition
from reset values ends well inside 10 fs.

The acquisition tests write no configuration register, so they run in hybrid
mode. On a single tone every pattern falls back, and its skew signs come from
the running-sum errors once the gain exponent is within GEAR_SLACK of its
final value, which the reset gain gears reach after 96 windows. The reset
skew gear then takes seven steps of 32 windows down to its final exponent of
15. ``skew_converge`` runs 240 windows.

The spur requirement holds for each tone after convergence on that tone, so
the sweeps run one tone per run, selected by ``+tone`` from 100 MHz to
3.2 GHz in seven equal steps, the last tone two bins below 3.2 GHz. Every
run converges on its tone and measures it from the next update beat, in a
record of 4096 beats that sees one set of coefficients and DTC codes.
``solver_tone_fallback`` runs 240 windows in the corrector and 600 in
trim-only (``+windows``). With every pattern falling back (SOLVER_CFG with
DET_SHIFT = 0 forces it on a tone), the transaction model alone, on the
testbench's mismatch of seed 1, puts the corrector under 10 fs rms from
about window 195 and every spur of the three CI tones under -100 dBFS
after 240 windows. Trim-only, which follows its codes from the output, is
still at 30 to 40 fs rms after 400 windows, and after 600 its worst spur
is -101.7, -90.7 and -85.5 dBFS on the three tones.

``spur_sweep_skew`` runs 1400 windows in both variants. With every lane at
2 ps the residual falls by only about 0.2 fs rms a window at the final
step, and on seed 1 the corrector is still at 243 fs rms on the 3199.8 MHz
tone after 240 windows.

``spur_sweep`` injects no skew, but in hybrid mode the totals move as soon as
the gain exponent is within GEAR_SLACK of final, while the gain error still
reads as a false skew. The sweep therefore waits 224 windows after the offset
and gain have converged, which brings the skew gear to its final step and
the totals back. With the 8 windows of release 1.0 the transaction model
gives 51 spurs above -78 dBFS on seed 1 of the corrector (worst -57.9 dBFS).

``skew_large_step`` checks the sign loop of statistics-only mode. In hybrid
mode the solver steps each lane by up to 14 times the gear step, so the
test commits MODE = 0 with its gears. The step of 2^31 integrator LSBs pushes c against its
clamp on every update until the gear brings it inside the digital range,
and the trim then hands over one code an update. Every update is checked
as a handover (one code, strobed L_apply ahead, read back as the DTC holds
it), INT_LIMIT must be set, and the residual must end under 10 fs rms.

The handover tests start from 300 fs and check handovers only after 112
windows, when the skew gear is final too, because a coarse skew step lands
on the same beat as a handover. They do not wait for full convergence,
because their checks do not depend on it.

Reset gears
-----------

We chose the reset values of WIN_LOG2 and the step and gear registers with
the transaction model alone, driven by the sub-ADC and DTC models of the
testbench (``make model-acquire``, options in ``ACQUIRE_ARGS``). The runs
inject the mismatch of ``skew_converge`` on a 1.3 GHz tone at -1 dBFS and
write no register. The reset values of 0x0C0F, 0x0812, 8, 0x0C18, 8, 0x0C18
and 16 meet the targets in both variants, so the two variants share them.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - run (seeds 1 to 4, 300 windows)
     - offset within 0.25 LSB, gain within 2e-4
     - skew under 10 fs rms from
     - final skew
   * - corrector
     - 41 to 42 windows, 42 to 49 windows
     - window 154 to 160
     - 0.47 to 0.88 fs rms
   * - corrector, ``limits``
     - 26 windows, 26 windows
     - window 156 to 161
     - 0.48 to 0.62 fs rms
   * - trim-only
     - as the corrector
     - never
     - 14.0 to 19.1 fs rms
   * - trim-only, ``limits``
     - as the corrector
     - never
     - 12.1 to 16.6 fs rms

Window 160 is about 780,000 cycles from reset, inside 2^21. Trim-only
settles after about 180 windows and cannot reach 10 fs, because one DTC
step of 50 fs leaves 14.4 fs rms at best.

Trim-only skew loop
-------------------

The trim-only tests check the same trim state against the harness after
every update, with c left at 0, and compute the residual without the
digital part. In ``trim_settle`` every lane sits 0.3 to 0.4 of a step from
its nearer code, on alternate sides. After 24 updates every lane must be
within half a step of lane 0, and over the next 40 updates no code may move
and no DTC may be strobed. ``skew_bowed`` needs every lane within one step
of lane 0.

``trim_events`` starts as ``trim_settle`` and then commits lane 5 three
codes below its settled code. The lane must reach its code again on the
third update, moving one code an update, may pass it by one code before
the sign reverses, and must then hold for 8 updates. A calibration restart
must strobe nothing within its 1024 cycles. The restart returns every lane
to seek, so each lane may step once toward the other code of its bracket
and back (30 strobes on seed 1), and the codes must be the settled ones 8
updates later and hold for 8 more.

``skew_converge`` and ``spur_sweep_skew`` run on trim-only as well, against
the same targets. The 10 fs target is expected to miss, and the miss is
listed in ``dv/known_failures.txt`` with its figure. In hybrid mode
trim-only has no bracket-and-hold, so on a tone a lane between two codes
keeps moving between them, and the residual wanders between about 12 and
25 fs rms. That is close to the spur target on the upper tones. In the
transaction model with every pattern falling back, trim-only at the limits
(the model's own draw of seed 1, 600 windows) reaches -78.0 dBFS on the 1428.6 MHz tone, -76.4 dBFS
on the 1871.4 MHz tone and -75.7 dBFS on the 3199.8 MHz tone, and every
other tone stays under -84 dBFS.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - run (``make test``, seed 1)
     - corrector
     - trim-only
   * - ``skew_converge``, 240 windows
     - 4.16 fs rms, under 10 fs from window 196
     - 18.4 fs rms
   * - ``skew_bowed``, 120 windows
     - 2.99 fs rms
     - 24.4 fs worst against lane 0
   * - ``skew_large_step``, 280 windows
     - 0.56 fs rms, 1124 handovers, abs(c) up to 31258
     -
   * - ``handover_drift``, hybrid mode
     - 43 handovers, q Q + c moved by up to 621 units against 900, output
       step up to 0.861 LSB
     -
   * - ``trim_settle``
     -
     - last code move on update 9, 20.0 fs worst against lane 0, then no
       strobe for 40 updates
The latency of 6 cycles after every reset and realignment is covered by
``passthrough``.

Out-of-band solver
------------------

The solver replaces the lane-wise gain and skew loops in the hybrid and
out-of-band-only modes. Its arithmetic is checked in a unit testbench of
``bdl_loop_solver`` against a double-precision reference of our own, and the
top-level tests check the engine against the transaction model beat by beat
as every other test does.

Unit testbench
~~~~~~~~~~~~~~

``make unit-solver`` builds ``dv/unit/solver`` under ``build/unit-solver`` for
both variants and runs seeds 1 to 3 of the corrector and seed 1 of trim-only.
A shell module packs the configuration, holds a readout bank that answers one
cycle after ``loop_stats_sol_rd_en``, and the C++ side plays the gain
integrators and the trim (a loaded total is clamped to a per-lane range and
applied two cycles after its command).

The statistics of a window are synthetic. The lane parts u_k and v_k of every
instant are built from their transforms across lanes, so each pattern gets
its own power and its own coupling between Z_m and W_m, and the sum of the
lane parts is converter noise alone, as on a band-limited input. Lane gain and
skew errors add a_k u_k + t_k v_k to u. B, C, the Nyquist sums and the moment
sums are then formed exactly as the statistics form them, with the instants
at lanes p and p + 8 and the moments on every sixteenth instant.

The reference keeps the moment average and the wanted values exactly, because
they are integer recursions in the specification. The gradient with its
Nyquist term, the transforms of B, C and the in-band errors, e_G = P2 b - P1 c
and e_T = P0 c - conj(P1) b, and the P2 share test are computed in double
precision. The band and resolution tests are integer arithmetic on the
average in the specification, so the reference computes them exactly. A
sign is compared only where its double value is further from zero than 1.5
times the worst error of the fixed-point path (the 24-bit normalization, the
2^14 twiddles and the moment shifts), and the P2 share test only where the
rounding of the double sum cannot change its outcome. For every
window the testbench then forms the integrator update for every combination
of the signs left open, by the exact integer inverse transform with lane 0
re-referenced, the leak, the midrange and the saturations, and the RTL's
gain write and trim loads must equal one of them. Held values, the held lane
mask, the fallback mask, ``solver_int_limit``, and the advance pulses are
checked on every window.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - scenario
     - what it shows
   * - ``warm_up``
     - every pattern falls back until the window that brings the average to
       WARM_UP windows, after reset and after ``solver_clear``
   * - ``pure_patterns``
     - a pure gain or skew error on each pattern, as cos and sin and of both
       signs, is solved with the sign that removes it
   * - ``singular_blind``
     - a pattern with W_m = Z_m (singular) or with no skew moments at all
       (p0 p2 = 0) is not resolved, so every pattern falls back (0x1FE). A
       pattern whose W_m is uncorrelated but under the P2 share (blind)
       falls back alone. The pattern takes its in-band step in hybrid mode
       and in mode 3, and out-of-band-only mode takes no step for it, and
       none at all when every pattern falls back
   * - ``band``
     - a band at the 2^-7 share of the P0 sum passes and one LSB below it
       sends every pattern to fallback, and a tone whose images leave the
       other bands empty falls back everywhere
   * - ``resolution``
     - pattern m with det exactly at its threshold (p0 p2 >>> (14 - R[m]))
       is resolved, and with det one below it every pattern falls back
       while the others pass every test, for each m. With DET_SHIFT at 0 and
       at R[m] - 1 the shift of pattern m is 0, so it is resolved with
       p1 = 0 and not with p1 = 1
   * - ``closed_loop``
     - 240 windows with random errors, gears, and frozen, overrange, invalid,
       saturated and discarded windows. The error must fall to 1/20
   * - ``held_lane``
     - a lane whose total the trim clamps holds the difference, and the
       statistics, which see the held skew, still converge
   * - ``gain_saturation``
     - a gain beyond the 28-bit integrator is held and pulses
       ``solver_int_limit``
   * - ``commit_reload``
     - applied values moved from outside reload the wanted ones
   * - ``modes``
     - statistics-only mode leaves the solver idle
   * - ``skew_disabled``
     - no trim command with SKEW_EN clear, or TRIM_EN clear in trim-only

The solve must end, with every output written, within 256 cycles of
``eval_solver_start``. That is our share of the shortest gap of 512 beats
at L_apply = 127, after the copy into the readout bank and the evaluation,
and the top-level test ``solver_readiness`` checks the whole path.

``make unit-solver-reference`` runs the same scenarios with the reference in
place of the RTL, which checks the testbench itself.

Top-level tests
~~~~~~~~~~~~~~~

The noise tests use white noise band-limited to 3.2 GHz at 350 LSB rms (the
harness's BandNoise), 0.3 LSB of thermal noise, offsets up to 20 LSB, gains
up to 2 %, skews up to 2 ps and DTC step errors up to 3 %, with lane 0 at
+2 % and +2 ps and lane 6 at -2 % and -2 ps. They start from the reset
configuration (hybrid mode) and write no register. After every update the
residual is computed against the harness as in the skew tests, and the gain
error as the rms of the lane gains against their mean. The targets are
10 fs rms after 2^21 cycles and 15 fs rms under a drift of 1 fs per 2^16
cycles. Trim-only is held to the same targets and reports its floor of
14.4 fs rms, one DTC step of 50 fs.

``solver_residual``, ``solver_drift`` and ``solver_mixed`` take the noise
edge in GHz from ``+edge`` (3.2 by default), and the noise is flat to
200 MHz below it. The long suite also runs ``solver_residual`` in both
variants and ``solver_drift`` in the corrector on seed 1 with edges of 3.0
and 3.1 GHz. Pattern 1 takes its input from 2.75 to 3.2 GHz, and without
input up to 3.2 GHz it falls back and keeps skew errors of a few hundred
fs, so the residual target is not expected to hold at either edge. A target
miss names its edge, and the misses are listed in ``dv/known_failures.txt``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - test
     - what it checks
   * - ``solver_residual``
     - the residual after 2^21 cycles (CI: 200,000 cycles of the corrector,
       where the residual must fall)
   * - ``solver_drift``
     - the worst residual over 2^21 cycles of drift after 2^21 of acquisition
   * - ``solver_mixed``
     - a -10 dBFS tone at 1.3 GHz on noise at 300 LSB rms, against the
       residual target
   * - ``solver_tone_noise``
     - offsets up to 10 LSB, gains up to 1 %, skews up to 2 ps and 0.3 LSB
       rms of thermal noise per lane, on noise at 300 LSB rms to 3.2 GHz
       with a -10 dBFS tone at bin 11833 (1300.0 MHz), from the reset
       configuration. After 40 windows (``+windows``) the rms skew error,
       in trim-only from the DTC codes alone, must be at most half the
       injected one
   * - ``solver_noise_edge``
     - the mismatch of ``solver_tone_noise`` on noise at 300 LSB rms whose
       edge is at 3.0 GHz (``+edge``), for 48 windows (``+windows``). From
       window WARM_UP on, neither the rms gain error nor the rms skew error
       may exceed its value after update WARM_UP - 1 by more than 5 %, as
       in ``solver_few_tones``
   * - ``solver_held_lane``
     - lane 5 at +5.2 ps and lane 6 at -4 ps. Lane 5 must show as held in
       SOLVER_STATUS with TRIM_LIMIT set, and the other lanes must meet the
       target
   * - ``solver_readback``
     - register fields, and the sum of OOB_B over the lanes, which is the
       energy of the residual and must be positive on noise
   * - ``solver_mode_commit``
     - statistics-only, then hybrid, out-of-band-only and mode 3 by commits.
       After each commit the first WARM_UP - 1 windows must show every
       pattern in FALLBACK, out-of-band-only must move no gain and no total
       during them, and no pattern may fall back on the four windows after
   * - ``solver_overrange``
     - overrange on lane 3 on every beat: no gain or total moves for 12
       windows, FRZ_OVR is set and counted on every window, and the loops
       move again within six windows once it stops
   * - ``solver_zero``
     - FRZ_POWER on every window, nothing moves, no strobe after E_1, every
       pattern falls back and the solver sums read zero
   * - ``solver_nyquist``
     - a -1 dBFS tone at 3.55 GHz: FRZ_GUARD and FRZ_SENS on every window
       and counted, and no gain and no total moves
   * - ``solver_guard``
     - a -1 dBFS tone at 3.3 GHz: FRZ_GUARD on every window and counted,
       with no other freeze reason needed, and no gain and no total moves
   * - ``solver_fs32``
     - a tone at 7 fs/32: FRZ_PWR_SPREAD holds gain and skew, and every
       pattern falls back
   * - ``solver_trim_tone``, ``solver_trim_noise``
     - trim-only with every lane 0.3 to 0.4 of a step from its nearer code,
       on a 1.3 GHz tone and on noise. After 2^21 cycles no code may move
       for 40 updates
   * - ``solver_tone_fallback``
     - one coherent tone chosen by its bin (``+bin``), -1 dBFS less 2 % and
       20 LSB so that no lane overranges, offsets up to 20 LSB, gains up to
       2 %, skews up to 2 ps and 0.3 LSB rms of thermal noise per lane,
       from the reset configuration. SOLVER_STATUS must show every
       pattern in FALLBACK (0x1FE) after every update from window WARM_UP
       on, and the spurs of the same tone after 240 windows (600 in
       trim-only) must stay under -78 dBFS and their analytic bound. CI runs
       bins 911 (100.1 MHz), 7281 (799.9 MHz) and 9103 (1000.1 MHz)
   * - ``solver_few_tones``
     - coherent tones chosen by their bins (``+bins``), each at one level so
       that their sum peaks at -1 dBFS less 2 % and 20 LSB, with the
       mismatch of ``solver_tone_fallback``, from the reset configuration.
       From window WARM_UP on, neither the rms gain error nor the rms skew
       error may exceed its value after update WARM_UP - 1 by more than 5 %.
       After 48 windows (``+windows``) the worst spur must be no more than
       3 dB above the worst spur of the statistics-only reference after as
       many windows, and the spurs of both runs must stay under their
       analytic bound. CI runs four tones at bins 1911, 10285, 18113 and
       26123 (209.9, 1129.9, 1990.0 and 2870.0 MHz), six at bins 1585,
       3497, 8007, 15407, 19247 and 26773 (174.1, 384.2, 879.7, 1692.7,
       2114.5 and 2941.4 MHz), and eight at bins 25669, 22301, 18933,
       14565, 11197, 7555, 3915 and 1183 (2820.1, 2450.1, 2080.0, 1600.2,
       1230.1, 830.0, 430.1 and 130.0 MHz)
   * - ``solver_readiness``
     - L_APPLY = 127 with windows of 2^12 beats on noise, run past window 48,
       whose gap is within 24 beats of the minimum. The loop checker's
       readiness assertion fails the test when a value is late, and the run
       must end with every pattern solved and a total moved

Each tone set of ``solver_few_tones`` fills the band of every pattern,
which for pattern m is [3.2 - 0.45 m, min(4.0 - 0.45 m, 3.2)] GHz in signed
frequency, where a tone at f counts at +f and -f, so the band test passes.
Every band holds a tone at least 30 MHz inside its edges in all three sets.

- The four-tone set puts one tone in every band.
- The six-tone set puts two tones in the bands of patterns 4, 7 and 8 and
  one in each of the others.
- In both, no sum or difference of two tones lies within 10 MHz of a
  multiple of 450 MHz, so no mismatch image of one tone falls near another
  tone.
- The eight-tone set puts two tones in the bands of patterns 2 to 8 and
  only the 2820.1 MHz tone in the band of pattern 1, where its regressor
  sits in the transition of G. Its tones at 2820.1 and 1230.1 MHz, and
  those at 2450.1 and 1600.2 MHz, both sum to 4050.2 MHz, 0.2 MHz from nine
  times 450 MHz, and 2820.1 less 130.0 MHz lies 9.9 MHz from 2700 MHz. The
  mismatch images of these tones therefore fall on or near other tones.

A band that holds one tone either fails the common conditioning test, so
that every pattern falls back, or leaves its own pattern unresolved, while a
band that holds two tones can be solved. On seed 1, in both variants, the
four- and six-tone sets leave every pattern in FALLBACK (0x1FE) on every
update from window WARM_UP on. The eight-tone set leaves pattern 1 alone in
FALLBACK (0x002) at every eighth update from window 8 on.

The statistics-only reference is a second instance of the transaction model
driven by its own sub-ADC bank and DTC model, built from the seed, errors and
tones of the run. It commits MODE = 0 right after reset, runs the same number
of windows and measures its spurs in the same way, and it never reads the
design. The model drives its DTC port with each output beat, so the reference
applies a strobe one cycle later than the testbench does.

The skew steps of the patterns that fall back wait for the gain gear, so
in these 48 windows only solved patterns move skew. The skew check
therefore holds trivially on the four- and six-tone sets and bites on the
eight-tone set, where the skew error falls from 1249 fs rms to about
320 fs rms. A run takes about 35 s in either variant.

Cover points
~~~~~~~~~~~~

The unit testbench counts the following and fails when one is missed:

- every pattern falling back, in ``singular_blind`` (one pattern at a time
  when blind, all of them when one is not resolved, in each mode),
  ``resolution`` and ``warm_up``
- every sign of every degree of freedom: in ``closed_loop`` the real and
  imaginary part of every pattern (the real part alone for m = 8) must take
  a negative and a positive step for gain and for skew, and at least 2000
  solved signs must be compared, 90 % of those the double precision can
  decide
- a held lane, in ``held_lane`` (at least 40 windows) and
  ``gain_saturation``

At the top level ``solver_held_lane`` reads the held lane in SOLVER_STATUS,
``solver_zero``, ``solver_fs32``, ``solver_tone_fallback`` and
``spur_sweep_skew`` expect every pattern in FALLBACK, and
``solver_nyquist`` expects FRZ_GUARD and FRZ_SENS on every window with no
gain or total skew moving.

Formal proofs
-------------

``make formal`` proves, by k-induction at the shipped sizes, that every commit
lands on its sample in all lanes, and that every handover does. For a
handover, and for a commit that moves a lane's DTC code, the proof covers
every lane, every L_apply from 0 to 127 and every lane offset f. The lane's
DTC is strobed exactly L_apply cycles ahead of the landing, its c changes on
the landing sample and on no other, and q Q + c is the same before and after.
A handover always lands from lane 0 of its update beat, so the offsets other
than 0 come from commits. The same three properties run as assertions of the
trim checker in every simulation.

Two more proofs cover the snapshot trigger and the window schedule. One shows
that a capture fires on the cycle the specification gives for each trigger,
that an index capture starts on the beat holding sample N, that a cancelled
capture never starts, and that buffer beat 0 holds the firing beat. The other
shows that every window that is not abandoned closes on its beat W - 1, that
the next starts G + 1 beats later, and that without a commit holding the
schedule a window closes within W + 1023 beats. Both are unbounded, and their
assertions run in every simulation as well.

Snapshot buffer
---------------

The snapshot tests run on both variants. Every SNAP_DATA read is compared with
the model, which keeps its own copy of each capture and reports the wait
states and the refusal the specification gives. Each test also keeps the codes
it drove and the TDATA beats it observed, by input cycle, and checks every word
it reads against them: a raw capture must hold the driven codes sign-extended,
and an output capture the beats sent on TDATA from the firing cycle on. The
firing cycle, SNAP_FIRST and the completion cycle D are computed in the test
from the arming cycle and TB_COUNT.

To test the busy boundaries, a read is placed so that its access phase is
first seen on a chosen cycle. A refused read must complete on that cycle with
zero data, and a served read exactly two cycles later. Reads queued back to
back must complete every four cycles.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - test
     - what it shows
   * - ``snap_immediate``
     - immediate captures from both sources with all 8192 words read back
       back to back, refused reads during a capture with SNAP_READ_ERR and no
       APB_ERR, arming and SOURCE writes refused while busy, a read refused on
       D - 1 and served on D, SNAP_DONE seen from D, ``irq`` from SNAP_DONE
       and SNAP_READ_ERR, and a read before any capture
   * - ``snap_index``
     - index triggers at every value of N mod 16, alternating the source, with
       SNAP_STATUS on the firing cycle and after it, an index already passed
       (fires on the arming cycle) and one 2^58 cycles ahead (never fires)
   * - ``snap_marker``
     - marker triggers at MARKER_SHIFT of 4, 6, 7 and 10, where the first
       captured beat must carry the marker
   * - ``snap_realign``
     - captures that fired before a realignment run on, index and marker
       triggers cancelled by a realignment (also on the cycle the index would
       fire) with the buffer busy through that cycle and its contents kept,
       an immediate capture armed on a realigning cycle, and a capture across
       a commit landing
   * - ``snap_cancel``
     - CANCEL of an armed capture, after firing and while idle, refused
       SNAP_CTRL writes, TRIGGER = 3, byte strobes on ARM, writes to
       read-only snapshot registers, and a CANCEL on a realigning cycle
   * - ``snap_reset``
     - hardware reset during a capture and while an index capture is armed,
       with SNAP_STATUS or SNAP_DATA as the first access after the release,
       and a capture after the reset
   * - ``cover_snap_index_boundary``
     - raw index captures at 10 cycles below, exactly on and 50 above cycle
       number 3 x 2^30, after a realignment to 200 cycles below it, fire
       where the reloaded count reaches N, and so do captures armed on the
       cycle after the realignment. Index captures armed by a write acting
       on a realigning cycle are cancelled with SNAP_CANCELLED

Cover points
------------

The cover points are SVA ``cover property`` statements in bound modules,
one per unit, next to the checkers in ``dv/checkers``. The cover statements
of the checkers count as well. They are compiled into both testbenches
together with line and branch coverage, so every run of ``make test`` writes
its own coverage file. ``make coverage`` merges the files of the CI suite over
both variants and reports, for every unit, the lines and branches hit against
a target of 90 % each, and every cover point as hit or missed. A missed point,
a unit under target, a run with no data and data older than its testbench all
fail the report. A point that only one variant can reach counts when that
variant hits it.

``dv/coverage/exclusions.txt`` lists the lines and branches left out of the
figures, each with its reason. They are of two kinds:

- unreachable: constant functions that run only during elaboration, and
  branches that no legal stimulus can take at the shipped parameters
- uncounted: functions that return from inside a branch, which Verilator
  5.052 counts wrongly (the branch that returns always reads zero). Each
  such entry names the cover points that measure the same behaviour instead

No pragma in the RTL switches coverage off.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - point
     - what it shows
     - where
   * - ``c_land_strobed``, ``c_land_plain`` (for every f)
     - a commit landing with N mod 16 = f, with and without DTC strobes
     - ``bdl_top_cov``
   * - ``c_reset_mid_traffic``, ``c_reset_access_first``
     - a hardware reset after traffic, and an access completing on the
       first or second edge after the release
     - ``bdl_top_cov``
   * - ``c_restart_alone``, ``c_realign_alone``
     - a calibration restart and a realignment with no commit and no
       capture pending
     - ``bdl_top_cov``
   * - ``c_sysref_off``, ``c_sysref_mode3``, ``c_sysref_one_shot``,
       ``c_sysref_one_shot_unarmed``, ``c_sysref_continuous``,
       ``c_sysref_continuous_in_phase``
     - a SYSREF edge in every mode, realigning or not
     - ``bdl_timebase_cov``
   * - ``c_commit_arm``, ``c_commit_now``, ``c_commit_lead_minimum``
     - arming at an index, with NOW, and at exactly the minimum lead
     - ``bdl_timebase_cov``
   * - ``c_cancel_armed``, ``c_cancel_after_stop``, ``c_cancel_idle``,
       ``c_cancel_after_fire``
     - CANCEL of an armed commit, after it stopped the schedule, with
       nothing armed and after firing
     - ``bdl_timebase_cov``
   * - ``c_realign_armed``, ``c_realign_armed_stopped``, ``c_realign_fired``
     - a realignment with a commit armed, after its stop, and after firing
     - ``bdl_timebase_cov``
   * - ``c_fire_l_apply_0``, ``c_fire_l_apply_max``
     - a commit firing at L_apply of 0 and 127
     - ``bdl_timebase_cov``
   * - ``c_frz_ovr`` to ``c_frz_ofs_delta``
     - each of the seven freeze reasons on a completed window
     - ``bdl_loop_cov``
   * - ``c_ovr_one_lane``, ``c_ovr_lane0_only``
     - overrange on one lane other than 0, and on lane 0 alone
     - ``bdl_loop_cov``
   * - ``c_skew_waits_gain``
     - the skew loop held for the gain gear
     - ``bdl_loop_cov``
   * - ``c_update_dropped``, ``c_restart_discard``, ``c_gear_restart``
     - an update dropped by a stop, a restart that discards a completed
       window, and a gear restart
     - ``bdl_loop_cov``
   * - ``c_ofs_gear_step``, ``c_gain_gear_step``, ``c_skew_gear_step``,
       and the ``_gear_commit`` points
     - a gear step of each loop, and a gear restarted by a commit of its
       step or gear register
     - ``bdl_loop_cov``
   * - ``c_ofs_step_up`` to ``c_skew_step_down``, ``c_ofs_leak``,
       ``c_gain_leak``
     - steps of both signs in each loop, and a nonzero offset and gain
       leak
     - ``bdl_loop_cov``
   * - ``c_ofs_saturated``, ``c_gain_saturated``, ``c_recenter_saturated``
     - saturation of an offset or gain integrator, and of the gain
       re-centering
     - ``bdl_loop_cov``
   * - ``c_handover_up``, ``c_handover_down``, ``c_handover_to_max``,
       ``c_handover_to_min``, ``c_handover_two_lanes``
     - a handover in each direction, onto each code limit, and in two lanes
       on one update
     - ``bdl_trim_cov``
   * - ``c_handover_refused_max``, ``c_handover_refused_min``
     - a handover refused at each code limit
     - ``bdl_trim_cov``
   * - ``c_commit_c_clamped``, ``c_restart_c_clamped``,
       ``c_update_c_clamped``, ``c_midrange_saturated``,
       ``c_update_t_saturated``, ``c_commit_code_lanes``, ``c_skew_leak``
     - c clamped by a commit, a restart and an update, T saturated by the
       midrange and by a lane update, a commit loading every lane, and a
       nonzero skew leak
     - ``bdl_trim_cov``
   * - ``c_load``, ``c_load_clamped``, ``c_load_at_code_max``,
       ``c_load_at_code_min``, ``c_load_clamped_at_code_limit``,
       ``c_solver_handover``, ``c_load_saturated``
     - solver loads of a total, clamped, at each code limit, and followed by
       a handover. ``c_load_saturated`` cannot be reached, because the loop
       saturates a total to 32 bits before it loads it (listed in
       ``dv/known_failures.txt``)
     - ``bdl_trim_cov``
   * - ``c_seek_*``, ``c_hold_*``, ``c_recentre_up``, ``c_recentre_down``
     - the trim-only seek and hold rules: a step away, entering hold, a
       step back, a hold that counts and steps (also at TRIM_HOLD = 0), a
       step refused at a limit, re-centering both ways, and lanes returned
       to seek by a commit or a restart
     - ``bdl_trim_seek_cov``
   * - ``c_acc_saturated``, ``c_ovr_one_lane``, ``c_window_abort``,
       ``c_window_done``, ``c_read_field`` (for every field)
     - accumulator saturation, an overrange sample on one lane, a window
       aborted and completed, and a read of every statistic field
     - ``bdl_stats_cov``
   * - ``c_fire_now_*``, ``c_fire_index_*``, ``c_fire_marker_*``
     - a capture firing on each trigger from each source
     - ``bdl_snap_cov``
   * - ``c_index_carry_zero``, ``c_index_carry_plus``,
       ``c_index_carry_minus``, ``c_index_after_realign``
     - every carry of the low half of the index comparison, and an index
       compared against RELOAD on the cycle after a realignment
     - ``bdl_snap_cov``
   * - ``c_fire_on_realign``, ``c_cancel_realign_index``,
       ``c_cancel_realign_marker``, ``c_cancel_write``,
       ``c_cancel_write_on_realign``, ``c_cancel_while_capturing``,
       ``c_realign_while_capturing``, ``c_capture_done``, ``c_read_served``
     - a capture firing on a realigning cycle, cancels by realignment and by
       CANCEL (also on the same cycle), a CANCEL and a realignment during a
       capture, a completed capture and a served read
     - ``bdl_snap_cov``
   * - ``c_read_no_wait``, ``c_read_one_wait``, ``c_read_one_wait_error``,
       ``c_snap_read_two_waits``, ``c_commit_three_waits``,
       ``c_write_no_wait``
     - every number of wait states, and a one-wait read that ends in an
       error
     - ``bdl_regs_cov``
   * - ``c_read_unmapped``, ``c_write_unmapped``, ``c_write_read_only``,
       ``c_write_active_block``, ``c_write_stats_block``,
       ``c_write_snap_data``, ``c_win_log2_refused``, ``c_marker_refused``,
       ``c_l_apply_locked``, ``c_snap_ctrl_refused``
     - every cause of PSLVERR with APB_ERR
     - ``bdl_regs_cov``
   * - ``c_snap_read_refused``, ``c_commit_refused``, ``c_commit_multiple``,
       ``c_restart``, ``c_restart_refused``
     - a snapshot read refused while busy, refused commits (also with more
       than one op bit) and an accepted and a refused restart
     - ``bdl_regs_cov``
   * - ``c_commit_refused_armed``, ``c_commit_refused_fired``,
       ``c_commit_refused_lead``
     - an arming refused for a commit armed, for a commit fired and not
       landed, and for a lead under 1024 cycles alone
     - ``bdl_regs_cov``
   * - ``c_commit_refused_realign_t2`` to ``t4``, ``c_commit_cancelled_on_arming``,
       ``c_access_without_setup``
     - an arming refused for a realignment two, three and four cycles back, an
       arming cancelled by a realignment on the cycle before it, and an access
       whose first edge is already its access phase
     - ``bdl_regs_cov``
   * - ``c_write_partial_strobe``, ``c_write_no_strobe``,
       ``c_stats_low_read``, ``c_irq``
     - writes with some and with no byte strobes, a read of a statistic's
       low word, and ``irq``
     - ``bdl_regs_cov``
