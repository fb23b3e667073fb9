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

Planned with the skew loop and the handover
-------------------------------------------

- residual skew on noise band-limited to 3.2 GHz from reset defaults, with no
  mode writes, with injected gains and offsets as well as skews
- drift of 1 fs per 2^16 cycles
- trim-only with a bowed skew profile (lane k late by 20 k (16 - k) fs), where
  the running-sum error must bring every lane within one step
- trim-only on a stationary tone between two codes, where the code settles
- handovers at L_apply = 127 with the shortest window, at codes +63 and -64
  with the drift reversing, acquisition from 2 ps with the largest start step
- a commit of a total skew far from its code, and a Q commit with no output
  step
- the proof that every commit and handover lands on its sample in all lanes

Planned with the snapshot buffer
--------------------------------

- captures from both sources with each trigger at every index mod 16, reads
  during capture, and a reset in the middle of a capture
