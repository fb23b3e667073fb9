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
   * - ``freeze_fs32``, ``freeze_zero``
     - tones at multiples of fs/32 and zero input freeze the loops, with the
       freeze counters and status
   * - ``overrange_lane7``, ``overrange_lane0``
     - sustained overrange freezes its own lane, or every lane for lane 0
   * - ``cal_converge``
     - offset and gain acquisition from 20 LSB and 2 %, with lane 0 at +2 %
       and lane 9 at -2 %
   * - ``spur_sweep``
     - spurs on -1 dBFS tones from 100 MHz to 3.2 GHz against -78 dBFS and
       the analytic bound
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
     - statistics-mode skew acquisition on a -1 dBFS tone from 2 ps (lane 0
       at +2 ps, lane 6 at -2 ps) with offsets, gains and DTC step errors,
       to under 10 fs rms
   * - ``spur_sweep_skew``
     - spurs on -1 dBFS tones from 100 MHz to 3.2 GHz after convergence, with
       offsets, gains and skews at their limits
   * - ``handover_drift``
     - handovers on a 3.2 GHz tone under skew drift, each with q Q + c held
       and no output step
   * - ``handover_lapply127``
     - the same at L_apply = 127 with 4096-beat windows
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

Skew loop and handover
----------------------

The skew tests run on the corrector only and compare every beat, strobe and
APB response with the model, as every other test does. On top of that they
check the trim against the harness after every update, because the harness
knows the injected skews, the DTC codes in effect and their step errors:

- the code read back in ACT_TRIM is the code the DTC model holds, and
  ACT_SKEW reads q Q + c
- the residual of lane k is its injected skew, less its DTC code times the
  actual step, less c x 33.1 as, with the mean over the lanes removed

At every handover we check that the code moved by one, that the strobe came
exactly L_apply cycles ahead of the update beat, and that q Q + c moved by no
more than two loop steps (the lane's own step and the midrange). We also
compute, independently of the model, the corrected tone that the lane would
give if its state before the handover had held. A sine, cosine and constant
are fitted to the output error against it over the 512 beats on each side of
the update beat, and the change between the two fits is the output step,
which must stay under 1 LSB.

The drift in ``handover_drift`` and ``handover_lapply127`` is 16 fs per 2^16
cycles, sixteen times the specified rate, so that a short run sees several
handovers. The long run of ``handover_drift`` uses the specified rate.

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
   * - ``skew_converge``, ``spur_sweep_skew``
     - 12, 24/12, 40
     - ``skew_rms_fs``, ``skew_peak_fs``, ``skew_windows`` (first update
       after which the residual stayed under 10 fs), ``worst_spur_dbfs``,
       ``target_miss``
   * - ``handover_drift``, ``handover_lapply127``
     - 12, 22/18, 8
     - ``handovers``, ``handover_jump_lsb``, ``handover_total_units``,
       ``handover_physical_fs``, ``drift_rms_fs`` (worst over the drift),
       ``drift_final_rms_fs``
   * - ``handover_limits``
     - 12, 23/23, 0
     - ``limit_updates``, ``return_updates``
   * - ``commit_skew_far``
     - reset values
     - ``far_handovers``, ``q_commit_jump_lsb``

A spur above -78 dBFS is counted and printed, and a spur above its analytic
bound fails the test.

The skew error of a lane is D_k - D_{k+1}, so only lanes at a bend of the
residual profile see an error, and the bends must work their way along the
lanes. A 2 ps error on lane 0 takes several hundred windows to remove on a
1.3 GHz tone. With the reset gear of 16 windows the step runs out first, and
with the skew loop starting at once we measured 340 fs rms left after 208
windows. The acquisition tests therefore hold each skew gear for 40 windows
and run 600, which leaves the residual close to the 10 fs target (see
``dv/known_failures.txt``).

The skew loop waits for the final gain gear, which the acquisition gears
reach after 72 windows. The handover tests start from 300 fs and check
handovers only after 112 windows, when the skew gear is final too, because a
coarse skew step lands on the same beat as a handover. They do not wait for
full convergence, because their checks do not depend on it.

Planned with the skew loop and the handover
-------------------------------------------

- residual skew on noise band-limited to 3.2 GHz from reset defaults, with no
  mode writes, with injected gains and offsets as well as skews
- trim-only with a bowed skew profile (lane k late by 20 k (16 - k) fs), where
  the running-sum error must bring every lane within one step
- trim-only on a stationary tone between two codes, where the code settles
- acquisition from 2 ps with the largest start step
- the proof that every commit and handover lands on its sample in all lanes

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
