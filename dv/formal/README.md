# Commit landing proofs

The harness `bdl_timebase_formal.sv` wraps `bdl_timebase` with free inputs
for SYSREF, the loop flags, RELOAD, the SYSREF and marker registers and the
COMMIT_N value. A small model of the register side issues COMMIT_CTRL accesses
with three wait states, one at a time, and takes the go decision from the
refusal exactly as `bdl_regs` does. L_APPLY can be written between accesses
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

`make formal` runs the tasks of `bdl_timebase_commit.sby` in turn and fails on
any task that does not pass, unless it is listed in `dv/known_failures.txt` as
`<task> formal <reason>`. Logs are placed in `build/formal/<task>.log`.

| task | sizes | engine | result | time |
| --- | --- | --- | --- | --- |
| `prove_full` | shipped (LOW_W = 30, MIN_LEAD = 1024) | smtbmc bitwuzla, k-induction, depth 6 | proven, unbounded | 60 s |
| `prove_small` | LOW_W = 8, MIN_LEAD = 4 | smtbmc bitwuzla, k-induction, depth 6 | proven, unbounded | 43 s |
| `cover_small` | LOW_W = 8, MIN_LEAD = 4 | smtbmc yices, steps 20 to 24 | all 8 covers reached | 5 s |
| `prove_early_start` | shipped, access may begin before cycle 0 | smtbmc bitwuzla, k-induction, depth 6 | proven, unbounded | 61 s |

The covers reach a landing with f not 0, a landing with f = 0 and L_apply not
0, a NOW commit, a realignment of an armed commit (also on F itself), a CANCEL
acting on F, a realignment after firing and a second commit after a landing.
The cover task only searches from step 20 on, because the unreachable
intermediate steps are slow to refute with the 60-bit counter.

MIN_LEAD must be a power of two. LOW_W must be at least 8, because the low
halves of the arming arithmetic carry L_apply and the fixed offsets.

## Early access

An access whose first cycle is the cycle before cycle 0 (the first cycle out
of reset, with `tb_front_valid_s1` low) sees a counter that has not started.
The timebase takes the cycle number of that start pulse as -1, so now is
exact and the commit lands on N. `prove_early_start` lets accesses begin on
that cycle, and the other tasks start them from cycle 0 on.
