# Commit landing proofs

The harness `bdl_timebase_formal.sv` wraps `bdl_timebase` with free inputs
for SYSREF, the loop flags, RELOAD, the SYSREF and marker registers and the
COMMIT_N value. A small model of the register side issues COMMIT_CTRL accesses
with three wait states, one at a time, from cycle 0 on. It decides the
refusal on the response cycle from the lead check of the timebase, the commit
state and the realignments, and holds back an arming on a realignment, exactly
as `bdl_regs` does. L_APPLY can be written between accesses
unless a commit is armed or fired. The harness comes out of reset once and is
never reset again.

Next to the design we keep a reference written from the Timebase and Commits
sections of the specification. It counts cyc(c) from reset and RELOAD, records
N, f and L_apply when a commit is armed, and clears the commit on a CANCEL
acting on F or earlier, on a realignment up to and including F, or on firing.
After firing it counts cycles from F, because a fired commit completes
whatever the counter does afterwards. The realignment itself is taken from
the stage-1 `realign` flag of the design, whose rule is checked in simulation
by `a_realign`.

## Properties

Every property is an immediate assertion in the harness and has a concurrent
twin in `dv/checkers/bdl_timebase_chk.sv`, so it also runs in every top-level
test.

| property | checker |
| --- | --- |
| the counter equals cyc(c) on every valid beat | `a_count_step`, `a_count_reload` |
| without a realignment on cycles t-4 to t-2, the lead check on the response cycle is set exactly when F - now, as a signed difference, is under the minimum lead | `a_lead_short` |
| a commit is only armed when none is armed or fired and not yet landed | `a_land_arm_idle` |
| an armed commit has F - now >= 1024 as a signed difference | `a_land_arm_lead` |
| NOW returns N = 16 (now + 1024 + L_apply + 8) | `a_now_index` |
| `tb_fire` is high exactly on the cycle with cyc(c) = F of an armed commit that was not cancelled, and never otherwise | `a_land_fire` |
| `commit_mask` holds lanes f to 15 on cycle n, lanes 0 to f-1 on cycle n+1, and zero on every other cycle | `a_land_mask` |
| no lane is set twice in one landing | `a_land_lane_once` |
| every lane is set by the last landing cycle | `a_land_lane_all` |
| `tb_trim_strobe_next` holds lanes f to 15 on cycle n - L_apply - 1, lanes 0 to f-1 on cycle n - L_apply, and zero otherwise | `a_land_strobe` |

A cancelled commit is covered by the fire, mask and strobe properties, since
the reference never fires it. The harness also asserts invariants that tie the
design's countdown (`remaining_high`, `remaining_low` and their zero flags),
`fire_due`, `armed`, `fired`, `land_count` and `commit_lane` to the reference.
They make the properties inductive within the length of one access.

## Tasks

`make formal` runs every task listed in `FORMAL_TASKS` of `dv/formal/formal.mk`,
one line per task as `<sby file>:<task>`, two at a time (`FORMAL_JOBS`). It
fails on any task that does not pass. Logs are placed in
`build/formal/<task>.log`. The list runs the longest task first, and the whole
target took about one minute on two busy cores.

| task | sizes | engine | result | time |
| --- | --- | --- | --- | --- |
| `prove_full` | shipped (LOW_W = 30, MIN_LEAD = 1024) | smtbmc bitwuzla, k-induction, depth 6 | proven, unbounded | 26 s |
| `prove_small` | LOW_W = 8, MIN_LEAD = 4 | smtbmc bitwuzla, k-induction, depth 6 | proven, unbounded | 32 s |
| `cover_small` | LOW_W = 8, MIN_LEAD = 4 | smtbmc yices, steps 20 to 24 | all 8 covers reached | 2 s |
| `prove_handover` | shipped, every lane, L_apply and f | smtbmc yices, k-induction, depth 1 | proven, unbounded | 41 s |

The covers reach a landing with f not 0, a landing with f = 0 and L_apply not
0, a NOW commit, a realignment of an armed commit (also on F itself), a CANCEL
acting on F, a realignment after firing and a second commit after a landing.
The cover task only searches from step 20 on, because the unreachable
intermediate steps are slow to refute with the 60-bit counter.

MIN_LEAD must be a power of two. LOW_W must be at least 8, because the low
halves of the arming arithmetic carry L_apply and the fixed offsets.

## Early access

The first access completes at E_1 at the earliest, so the start pulse of a
COMMIT_CTRL access never comes before cycle 0. The harness therefore starts
accesses from cycle 0 on, and `a_start_valid` checks the same in every
simulation.

# Trim handover proofs

The harness `bdl_trim_formal.sv` wraps the corrector's `bdl_trim` and the
coefficient stage of sixteen `bdl_skewfir_lane` instances. The sample path of
the filter lanes has no load and drops out of the model. The decision, the
firing with its lane offset f, the restart, the configuration, the shadows and
dirty bits and the skew commands are free inputs. The harness drives
`tb_trim_strobe_next` and the coefficient events of the filter lanes itself,
on the cycles the timebase and the sideband deliver them (the commit proof
above covers the timebase side). It comes out of reset once.

A handover lands with its update on X = D + L_apply + 3, D being the decision
cycle, from lane 0 of beat X on (Coefficient events in the specification).
Its landing sample is therefore always a multiple of 16, and every lane takes
it on the same beat. The only landing at another lane offset is a commit, so
the proof also covers a commit that moves a lane's DTC code (firing on F,
lanes f to 15 on n = F + L_apply + 8 and lanes 0 to f-1 on n + 1). With SKEW
clean such a commit is a handover made by software, T is held, and c takes up
the code step. The beat reaches the skew multiply 11 cycles after stage 1.

The watched lane and L_apply are free values held for the run, and f is free
on every firing, so one proof covers all sixteen lanes, every L_apply from 0
to 127 and every lane offset. A small DTC model loads the port code on a strobe
and applies it L_apply + 1 cycles later, which is input cycle c + L_apply for
a strobe at E_c.

## Properties

| property | harness | checker |
| --- | --- | --- |
| 1. the port strobes a lane whose code moves exactly L_apply + 1 cycles before its landing beat reaches stage 1 (E_(X - L_apply)), with the new code, and never otherwise, and the code in effect is the old one before the landing beat and the new one from it | `port_strobe == strobe_expected`, `dtc_now` | `a_strobe_lands`, `a_move_strobed`, `a_one_strobe_in_flight` |
| 2. the c applied to the lane's stage-12 sample is the old c before the landing sample and the new c from it, and changes on no other sample | `c_use[watch] == c_expected` | `a_c_only_on_landing`, `a_c_on_landing`, `a_c_kept` |
| 3. for a handover, (q' - q) Q + (c' - c) = 0 for the landed q' and c' and the q and c of the decision cycle, and for a committed code move with SKEW clean and no clamp, q' Q' + c' = q Q + c | `total_moved`, `total_landed` | `a_total_held` |

The c that lands with an update is the one the trim sends to the filter lane
on the cycle after the decision, and property 3 ties it to the decision's q
and c, so with the code rule of property 1 it is c - sgn(c) Q for a lane that
hands over and c otherwise. The c of a commit is checked against
clamp(T' - q' Q') for a lane with SKEW or DTC dirty and is the c in effect
otherwise. In the checker the landing of c is seen as the fall of the
filter's pending flag, because the trim-only build has no filter lane to
name. The checker takes L_apply and the stage-1 sideband from `bdl_top` by
hierarchical name, since the trim sees neither.

## Assumptions

Each restates a rule of the specification on the inputs of the trim.

- L_apply and the watched lane do not change during the run.
- A decision or a firing comes only when no update or commit is in flight and
  the reset code of the DTC is in effect. The first update lands long after
  E_1 + L_apply, updates are at least W + 512 cycles apart, the schedule stops
  1024 cycles before a firing, and the next window starts after the commit
  has landed. A firing never meets a decision.
- A decision or a firing comes at least five cycles after a restart. The
  schedule stops on the restart cycle, so an update still in flight was
  decided on it or earlier, and a restart is refused while a commit is armed.
- No restart while a commit is in flight. A restart during an update in
  flight is allowed and keeps that update.
- Skew commands come only outside flights, and the trim has finished them on
  every decision and firing. The loop sends them right after a window
  completes, thousands of cycles ahead of the decision, and the trim checker
  checks this in simulation (`a_commands_before_decision`,
  `a_command_settled`).

## Proof notes

Invariants tie the trim's port, strobe and recompute state, the filter lane's
pending flag and value, and the DTC model to the reference through a flight,
so induction closes at depth 1. The port, the strobes and the recompute
control are read from `bdl_trim_control`, the commit payload and the
multiplier from the watched lane's `bdl_trim_lane`. The lane keeps its own
copies of the recompute strobes and of Q, and further invariants hold them
equal to those of the control. The products q Q and q' Q' of a commit are
read from the lane's pipeline registers (`product_s2`, `subtrahend_s3`), and
the harness checks the multiplier's operands on the cycles they are formed.
The multiply itself is taken as correct. A second multiplier on equal operands
would make the solver prove the multiply again, which it does not manage in
useful time. The handover check of property 3 needs no multiply, because a
handover moves q by one at most. T is formed in 20 bits as the trim forms it,
which is exact because abs(q Q + c) < 64 x 4095 + 32768 < 2^19.

`cover_handover` reaches a handover landing with L_apply not 0, an update
landing with no handover, a restart while an update is in flight, committed
code moves on lanes below and above a nonzero f, a clamped SKEW commit and a
commit that leaves the lane alone. All seven were reached at step 36, the
first step searched, in 98 s. The task is not part of `make formal`. Run it
with `make formal FORMAL_TASKS=bdl_trim_handover:cover_handover`.

# Snapshot trigger and window schedule proofs

`bdl_snap_formal.sv` wraps `bdl_snap` alone. The stage-1 counter is a free
input constrained to count as in the Timebase section, and realignment,
marker, RELOAD and SNAP_N are free on every cycle. SNAP_CTRL requests follow
the register rules. Lane 0 of the raw codes and of TDATA carries the input
cycle number, and the buffer RAM is replaced by a module with free read data.
A reference written from the Snapshot buffer section fixes the firing cycle,
SNAP_FIRST, the status bits and every buffer write. It proves that a capture
fires on the cycle given for each trigger, that an index capture starts on the
beat holding sample N, that a capture dropped by CANCEL or a realignment never
starts, and that buffer beat j holds beat s + j.

`bdl_window_formal.sv` wraps `bdl_loop_seq`, which owns the window schedule,
with a free WIN_LOG2 (12 to 24), L_APPLY, stop, resume and restart requests. It
tracks windows as the statistics see them and proves that a window that is not
abandoned closes on its beat W - 1 and on no other, that the next starts G + 1
beats later with G from the gap LFSR, and that without a commit holding the
schedule a window closes within W + 1023 beats of the last close, restart or
hold. It assumes that a cancel never falls on the cycle of a new commit's stop,
which the timebase rules out.

Each property has a twin in `bdl_snap_chk` or `bdl_loop_chk`.

| task | sizes | engine | result | time |
| --- | --- | --- | --- | --- |
| `snap_prove_corrector` | shipped, latency 16 | smtbmc bitwuzla, k-induction, depth 6 | proven, unbounded | 3 s |
| `snap_prove_trim_only` | shipped, latency 6 | smtbmc bitwuzla, k-induction, depth 6 | proven, unbounded | 4 s |
| `snap_cover` | shipped | smtbmc yices, depth 20 | all 10 covers reached | under 1 s |
| `window_prove` | shipped, WIN_LOG2 12 to 24 | smtbmc bitwuzla, k-induction, depth 4 | proven, unbounded | under 1 s |
| `window_cover` | shipped | smtbmc yices, depth 12 | all 4 covers reached | under 1 s |
