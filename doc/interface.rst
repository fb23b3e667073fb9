Badalona-TIADC interface specification
======================================

The engine sits between sixteen SAR sub-ADCs and the capture logic of a
7.2 GS/s digitizer. Every cycle of the 450 MHz clock it takes one 12-bit code
from each lane, corrects offset, gain and sampling skew, and sends the sixteen
corrected samples out as one AXI4-Stream beat. Calibration runs in the
background on windows of the corrected output. This document defines what is
seen at the ports and registers, exactly enough to build a bit-accurate model
from it.

Two variants are built from one source tree with the top-level parameter
``TRIM_ONLY``:

* the corrector (``TRIM_ONLY = 0``) corrects offset and gain digitally and skew
  with a first-order Farrow filter plus the DTCs, with a latency of 16 cycles
* trim-only (``TRIM_ONLY = 1``) has no skew filter, corrects skew through the
  DTCs alone, and has a latency of 6 cycles

Both variants calibrate offset, gain and skew in the background. The reset
mode is hybrid, in which an out-of-band solver takes gain and skew from the
band between 3.2 GHz and Nyquist. Where the input cannot resolve every lane
pattern from that band, every pattern falls back to the in-band statistics,
and a pattern whose band carries no skew sensitivity falls back alone.
Statistics-only and
out-of-band-only modes can be selected. The snapshot buffer is built.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ``clk``
     - in
     - 1
     - 450 MHz clock, the only clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous active-low reset, released through a two-flop synchronizer
   * - ``adc_code``
     - in
     - 192
     - lane k in bits [12k+11:12k], two's complement
   * - ``adc_ovr``
     - in
     - 16
     - overrange flag of lane k in bit k
   * - ``sysref``
     - in
     - 1
     - synchronous to ``clk``, sampled with the codes
   * - ``m_axis_tvalid``
     - out
     - 1
     - low in reset, high from the first output beat on
   * - ``m_axis_tdata``
     - out
     - 256
     - lane k in bits [16k+15:16k], 12.4 two's complement
   * - ``m_axis_tuser``
     - out
     - 21
     - see the TUSER table
   * - ``dtc_code``
     - out
     - 112
     - DTC code of lane k in bits [7k+6:7k], signed
   * - ``dtc_update``
     - out
     - 16
     - strobe: the DTC of lane k loads its code
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4
   * - ``paddr``
     - in
     - 16
     - byte address, bits [1:0] ignored
   * - ``pwdata``, ``prdata``
     - in, out
     - 32
     - APB4
   * - ``pstrb``
     - in
     - 4
     - byte strobes, honoured on every writable register
   * - ``pprot``
     - in
     - 3
     - ignored
   * - ``pready``, ``pslverr``
     - out
     - 1
     - APB4
   * - ``irq``
     - out
     - 1
     - level, from a flop, see Status and counters

There is no TREADY. The consumer must take every beat.

Clock, reset and cycle numbering
--------------------------------

All ports are synchronous to ``clk``. ``rst_n`` resets every control flop
asynchronously and is released through a two-flop synchronizer. If ``rst_n``
is high at the rising edges E and E+1, the edge E+2 is the first at which the
logic runs, and it samples **input cycle 0**. Input cycle c is the beat sampled
at the input pins at edge E_c = E+2+c. Lane k of input cycle c is sample
16c + k before any SYSREF realignment.

While the block is in reset ``pready``, ``m_axis_tvalid``, ``dtc_update`` and
``irq`` are low and no APB transfer completes. The state after an input cycle
below 0 is the reset state.

An APB access that completes at edge E_t (``psel``, ``penable`` and ``pready``
high) **acts on cycle t**. Its effects (writes, commit arming and cancelling,
and the loading of the high-word latch) apply from input cycle t on. In the
same way, every scheduled comparison made for input cycle c uses
cyc(c-1) + 1, the number that cycle c has unless it realigns itself.

APB timing
~~~~~~~~~~

``prdata``, ``pready``, ``pslverr`` and ``irq`` are driven straight from flops,
as are ``dtc_code`` and ``dtc_update``. The response of an access is therefore
registered at E_{t-1}, one edge before it completes, and the block decides it
from what it holds during the cycle that ends there:

* ``pready`` and ``pslverr``, and every refusal, are decided from the state
  after input cycle t-2
* a read returns the register values as they were after input cycle t-2,
  whatever its number of wait states
* a counter comparison the access makes uses ``now`` = cyc(t-2) + 2

An access starts at the first edge E_s at which ``psel`` is seen high after
the previous access completed, which is normally its setup phase. With k wait
states it completes at E_{s+1+k}, so a read without wait states returns the
values held in the cycle that ends at its setup edge. The address, direction,
write data and strobes must be stable from E_s on, as APB4 requires.

After the release of reset the first access completes at E_1 at the earliest.
A setup phase seen at E_0 completes at E_1. An access phase seen at E_0
without its setup phase (the master started the transfer while the block was
in reset) counts as the start of the access, so it takes one wait state more
than its own count.

The table shows what a read acting on cycle t returns for each class of
register.

.. list-table::
   :header-rows: 1

   * - register
     - read acting on cycle t returns
   * - control, configuration, shadow and dirty registers
     - the value after cycle t-2, writes acting on t-2 included
   * - STATUS, counters, WINDOW_COUNT
     - events on cycles up to t-2, and clears acting on t-2 or earlier
   * - TB_COUNT_LO
     - idx(t-2), 0 for t = 1
   * - SYSREF_CAPT_LO, SNAP_FIRST_LO
     - the last rising edge or capture on cycle t-2 or earlier
   * - COMMIT_CTRL
     - armed, fired and stopped after cycle t-2
   * - SNAP_STATUS
     - the buffer state for cycle t-1, see Snapshot buffer
   * - HI words
     - the high-word latch, loaded by a LO read acting on t-2 or earlier
   * - statistics
     - the readout bank counted by WINDOW_COUNT after cycle t-2
   * - ACT_OFS, ACT_GAIN, ACT_SKEW, ACT_TRIM
     - as described under Registers

For example, with a commit armed and not fired, a realignment on cycle r that
cancels it, and REALIGN set in IRQ_EN, reads acting on cycles r to r + 2 and
``irq`` at E_r to E_{r+2} go as follows:

.. list-table::
   :header-rows: 1

   * - read acting on
     - r
     - r + 1
     - r + 2
   * - TB_COUNT_LO
     - idx(r-2)
     - idx(r-1)
     - RELOAD with bits [3:0] cleared
   * - SYSREF_CAPT_LO
     - previous edge
     - previous edge
     - idx(r-1) + 16
   * - STATUS.REALIGN, STATUS.COMMIT_CANCELLED
     - old
     - old
     - 1
   * - COMMIT_CTRL armed
     - 1
     - 1
     - 0
   * - ``irq``
     - old
     - old
     - 1

Data path
---------

Latency
~~~~~~~

The latency is counted in registers from pin to pin. The output beat of input
cycle c is sampled by the consumer at edge E_{c+16} in the corrector and at
E_{c+6} in trim-only. ``m_axis_tvalid`` is first seen high at E_16 (E_6 in
trim-only) and stays high until the next reset. Nothing in the path depends on
SYSREF, so the latency is the same after every reset and realignment.

Formats
~~~~~~~

.. list-table::
   :header-rows: 1

   * - quantity
     - format
   * - input code x
     - 12-bit two's complement
   * - corrected sample y
     - 16-bit two's complement, 4 fraction bits, saturating
   * - offset coefficient
     - 12-bit signed, 1/16 LSB, range +-128 LSB
   * - gain coefficient g
     - 16-bit signed, gain = 1 + g 2^-20, range +-3.125 %
   * - derivative estimate d
     - 18-bit signed, same scale as y
   * - digital skew coefficient c
     - 16-bit signed, 2^-22 of a sample period (33.1 as)
   * - DTC code q
     - 7-bit signed, -64 to +63, a positive code samples earlier
   * - DTC step equivalent Q
     - 12-bit unsigned, skew coefficient units, reset 1510
   * - total skew T
     - T = q Q + c, skew coefficient units

A lane sampled late by tau seconds needs a correction of
T = tau / (138.9 ps) x 2^22.

Offset and gain
~~~~~~~~~~~~~~~

Per lane, with x the code, ofs the lane's active offset and g its active gain
coefficient:

* s = 16 x - ofs
* y = sat16(s + ((s g + 2^19) >>> 20))

Here ``>>>`` is an arithmetic shift right (rounding toward minus infinity) and
sat16 clamps to [-32768, 32767]. A sample's own overrange flag is the input
flag of its lane OR-ed with a clamp in sat16.

Skew correction (corrector)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The skew filter works on the sample sequence y[n], n = 16m + k, across beat
boundaries. With the differentiator taps

.. list-table::
   :header-rows: 1

   * - i
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - h[i] (2^-15)
     - 32210
     - -15289
     - 9333
     - -6174
     - 4228
     - -3383
     - 1648

each sample is corrected as follows, with c the active skew coefficient of its
lane:

* a = sum over i = 1..7 of h[i] (y[n+i] - y[n-i])
* d = sat18((a + 2^14) >>> 15), clamped to [-131072, 131071]
* out = sat16(y - ((c d + 2^21) >>> 22))

The sample's own flag becomes its flag from the offset and gain stage, OR-ed
with a clamp in sat16 of the output and with a clamp of d when c is nonzero.
Samples before input cycle 0 count as zero with their flags clear.
The flag sent in TUSER is the OR of the offset-and-gain flags of samples n-7
to n+7, OR-ed with the sample's own flag, because a clipped neighbour spoils
d. In trim-only, the TUSER flag is the sample's own flag and out = y.

Zero offset, gain and skew coefficients give out = 16 x exactly in both
variants.

TUSER
~~~~~

.. list-table::
   :header-rows: 1

   * - bits
     - name
     - meaning
   * - 15:0
     - ``ovr``
     - overrange flag of lane k, as defined above
   * - 16
     - ``marker``
     - the beat's lane-0 sample index is a multiple of 2^MARKER_SHIFT
   * - 17
     - ``realign``
     - the counter was realigned on this beat
   * - 18
     - ``update``
     - a calibration update lands on this beat
   * - 19
     - ``commit``
     - a commit lands on at least one lane of this beat
   * - 20
     - ``win_start``
     - the beat is the first of a calibration window

Coefficient events
~~~~~~~~~~~~~~~~~~

Every coefficient changes only on an event tied to an input cycle. An update
event on input cycle X moves the new offsets, gains and skew coefficients of
all sixteen lanes into effect from lane 0 of cycle X on. A commit event moves
committed values into effect from its sample index N on (see Commits). In
every case the corrected sample of index n uses exactly one set of
coefficients, the old one before the event and the new one from it.

Timebase
--------

The block counts samples in a 64-bit index. idx(c), the index of lane 0 of
input cycle c, is a multiple of 16, and the cycle number is
cyc(c) = idx(c) / 16 (60 bits). After reset idx(0) = 0 and
idx(c+1) = idx(c) + 16 modulo 2^64, unless cycle c+1 realigns.

SYSREF
~~~~~~

``sysref`` is sampled with the codes. A rising edge is on input cycle c when
``sysref`` is high on cycle c and was low on cycle c-1 (it counts as low
before cycle 0). On every rising edge, in every mode, the value idx(c) that the
cycle would have had without realignment is captured in SYSREF_CAPT. Whether
the edge realigns depends on the mode in SYSREF_CTRL:

.. list-table::
   :header-rows: 1

   * - mode
     - realigns
   * - off (0)
     - never
   * - one-shot (1)
     - on the first rising edge at or after the cycle of the write that set ARM
   * - continuous (2)
     - when the phase counter p(c) is not 0
   * - 3
     - treated as off

The phase counter runs in every mode. p(0) = 0, and
p(c+1) = 0 if p(c) >= P - 1, else p(c) + 1, where P is SYSREF_PERIOD. A
realignment on cycle c sets p(c) to 0 for that cycle. With P of 0 or 1 the
phase counter is always 0.

A one-shot realignment on cycle r clears ARM at the end of cycle r + 1. A read
acting on r + 2 therefore still shows ARM set, and a write acting on r + 1
that sets ARM keeps it set.

A realignment on cycle c sets idx(c) to RELOAD with its low four bits cleared,
sets TUSER ``realign`` on that beat, sets the status bit REALIGN, increments
its counter, and cancels an armed commit that has not fired on an earlier
cycle (see Commits).

Markers
~~~~~~~

TUSER ``marker`` is set on every beat whose idx(c) has its low MARKER_SHIFT
bits zero, MARKER_SHIFT from 4 to 63.

Window timing never uses the counter, so a realignment does not move windows
or updates.

DTC port
--------

``dtc_code`` always holds the code last strobed on each lane. ``dtc_update[k]``
high at the edge E_c means that the DTC of lane k loads ``dtc_code[k]`` there.
The block assumes that the DTC applies the new code to the samples of input
cycle c + L_apply onward, where L_apply (0 to 127) is the L_APPLY register, and
the test harness models the DTC the same way. The strobe for a change landing
on input cycle X is at E_{X - L_apply}.

L_apply must not change between a strobe and its landing, or the DTC would
take the code at a different cycle from the one where c changes. A write of
L_APPLY acting on cycle t is therefore refused (see Registers) while an update
or a restart reload is due to land on a cycle X with t <= X <= t + 132. The
span covers the earliest decision, X - 130 for L_apply = 127, and the cycles
by which a decision trails the register. Like every refusal, this one is
decided from the state after cycle t-2, where *due to land* means:

* an update counts from the start of its window until it lands
* a restart reload counts from the CAL_RESTART that requests it until it
  lands on the restart cycle
* a schedule stop on cycle s that drops an update or a reload takes it out
  from cycle s on, so a stop on t-2 or earlier frees the write and one on
  t-1 or t does not. An update or reload that the stop lets land keeps
  counting until it lands
* a realignment moves no window, update or reload, so it changes nothing
* a commit refuses the write for as long as it is armed or fired

After reset the state of the DTCs is unknown, so every lane is strobed with its
reset code (0) at E_1. The block assumes the codes are in effect from input
cycle 1 + L_apply.

Calibration windows
-------------------

Calibration works on windows of W = 2^w beats, w = WIN_LOG2 of the active
configuration at the window's first beat (12 to 24). Windows are placed on
input cycles by a schedule that does not depend on the counter.

* Window j starts on input cycle X_j and covers cycles X_j to X_j + W - 1.
* It is followed by a gap of G_j beats, and X_{j+1} = X_j + W + G_j.
* G_j = 512 + (l_j & 511), where l_j is the gap LFSR state after it has
  stepped at the start of window j. The LFSR is 16 bits, resets to 0xACE1,
  and steps once at the start of every window, abandoned ones included, by
  l <- {l[14:0], l[15] ^ l[13] ^ l[12] ^ l[10]}. It is never reseeded except
  by a hardware reset. The pseudo-random gap keeps a tone from sitting at the
  same phase of every window.
* After reset the schedule starts with X_0 = 1024.

The update computed from window j is an update event on X_{j+1}. It lands
whether or not any loop is enabled or qualified, and carries the present value
of every integrator. The update is decided on cycle X_{j+1} - L_apply - 3, and
the statistics of window j and the integrator results are ready by then.

The schedule can be stopped and restarted (by commits, a realignment that
cancels a commit, and calibration restart, each described below). Stopping it
on cycle s means:

* a window in progress (X_j <= s <= X_j + W - 1) is abandoned: its statistics
  are discarded, no update comes from it, and WINDOW_COUNT does not move
* an update whose landing cycle X satisfies X - s <= L_apply + 3 still lands on
  X, because its values and strobes may already be out
* a later update is dropped, which sets UPDATE_DROPPED and increments its
  counter. The integrators keep the values it would have carried, and the next
  update that lands carries them.

Restarting the schedule from cycle r puts the next window at X = r, with the
gap LFSR continuing from its state.

Statistics
----------

The statistics are taken on the corrected output beat. For each lane k and
window, with y the output samples (sample n is lane k of cycle m, sample n-1 of
lane 0 is lane 15 of cycle m-1 and sample n+1 of lane 15 is lane 0 of cycle
m+1, whether or not those beats belong to the window):

.. list-table::
   :header-rows: 1

   * - name
     - definition
     - width
   * - SUM_k
     - sum of y[n]
     - 56-bit signed
   * - POWER_k
     - sum of y[n]^2
     - 56-bit unsigned
   * - MSD_k
     - sum of (y[n] - y[n-1])^2
     - 56-bit unsigned
   * - SENS_k
     - sum of (y[n+1] - y[n-1])^2
     - 56-bit unsigned
   * - OVR_k
     - number of samples with their own overrange flag
     - 25-bit
   * - OOB_B_k
     - B_k of the solver statistics (see Solver statistics)
     - 56-bit signed
   * - OOB_C_k
     - C_k of the solver statistics
     - 56-bit signed
   * - SAT_k
     - one sticky saturation flag per accumulator
     - 6 flags

Each accumulator saturates at 2^55 - 1 (SUM, OOB_B and OOB_C also at -2^55)
and sets its flag instead of wrapping. The flags of SUM, POWER, MSD and SENS
belong to their own lane. Flag 4 is set on every lane when any B_k or C_k
saturated in the window, and flag 5 on every lane when any moment sum
saturated. The solver statistics are built in both variants and run in every
calibration mode.

When a window completes, its values are copied into a readout bank that the
loops and the APB read until the next window completes. The copy happens no
later than 64 cycles after the window's last beat leaves the block, and
WINDOW_COUNT increments and WINDOW_DONE is set with it. An abandoned window
leaves the readout bank alone. A read of two statistics can straddle a copy,
so software reads WINDOW_COUNT before and after a group of reads.

Solver statistics
~~~~~~~~~~~~~~~~~

The solver statistics measure the band between 3.2 GHz and Nyquist, where a
band-limited input leaves only the images of the lane mismatch. They are
taken on a statistics path off the output path, so the output and its latency
do not depend on them.

**Statistics path.** For each sample n of the output:

* Corrector: with d_f the skew filter's clamped d of the same sample (see Skew
  correction), y_s = sat16(y + ((y g_k + 2^19) >>> 20) - ((h_k d_f + 2^21) >>> 22)).
* Trim-only: the path forms d_f from the output samples with the skew
  filter's seven taps and its clamp, takes x = sat16(y - ((c_k d_f + 2^21) >>>
  22)), and then y_s = sat16(x + ((x g_k + 2^19) >>> 20) - ((h_k d_f + 2^21)
  >>> 22)). Here c_k is the trim's c of lane k in effect for the beat, which
  changes with the same update and commit events as the corrector's active
  skew coefficient.

g_k and h_k are lane k's held gain and held skew (16-bit signed, see Out-of-band
solver). The path takes them from the loop on the first beat of every window
and keeps them until the next window's first beat. They are zero after reset.
Samples before input cycle 0 count as zero, and sat16 and sat18 clamp to the
16-bit and 18-bit signed range.

**Skew regressor.** In both variants the regressor d is the statistics' own
differentiator on y_s, d = sat18((sum over i = 1..16 of a[i] (y_s[n+i] -
y_s[n-i]) + 2^14) >>> 15), with the taps below (least squares on the relative
error up to 3.25 GHz). The skew filter's d_f is not a delay over the band that
pattern 1 maps into the guard band, and with it as the regressor pattern 1 can
stall far from its fixed point.

.. list-table::
   :header-rows: 1

   * - i
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
   * - a[i] (2^-15)
     - 32473
     - -15801
     - 10064
     - -7076
     - 5203
     - -3903
     - 2946
     - -2215
   * - i
     - 9
     - 10
     - 11
     - 12
     - 13
     - 14
     - 15
     - 16
   * - a[i] (2^-15)
     - 1648
     - -1204
     - 859
     - -591
     - 389
     - -239
     - 130
     - -42

**Residual filter.** G is a symmetric 193-tap filter, g[-t] = g[t], with a
gain of 65541 at Nyquist and at least 59.8 dB below that under 3.2 GHz. Its
taps for t = 0 to 96, ten to a line:

.. code-block:: none

     0:   6043  -5957   5704  -5297   4757  -4111   3393  -2637   1879  -1153
    10:    490     84   -549    896  -1118   1219  -1210   1106   -927    696
    20:   -437    173     75   -290    459   -573    629   -628    577   -483
    30:    360   -219     74     63   -182    275   -337    366   -362    329
    40:   -272    198   -115     30     49   -116    168   -201    214   -209
    50:    186   -151    107    -58     10     34    -71     98   -115    120
    60:   -114    100    -79     54    -27      1     22    -40     53    -60
    70:     61    -57     48    -37     24    -11     -1     12    -19     24
    80:    -27     26    -24     19    -14      9     -3     -1      5     -7
    90:      9     -9      8     -7      5     -4      2

Each tap is written in its canonic signed-digit form, g[t] = sum over r of
s_r 2^e_r with s_r = +1 or -1 and no two digits adjacent, which is unique.

**Instants.** A window of W = 2^w beats starting on cycle X holds N instants,
N = floor(2 (W - 18) / 256) x 256 (7936 for w = 12). Instant i = 0 to N-1
sits on beat X + 9 + floor(i / 2), at lane p_i = (floor(i / 2) + 8 (i mod 2))
mod 16, so every beat from X + 9 on carries two instants, on lanes p and
p + 8, and p advances by one lane every beat. Its sample index is
j_i = 16 (X + 9 + floor(i / 2)) + p_i. Through G and the regressor the
instants use samples of beats X + 2 to X + W - 3 only, so every one of them
belongs to the window and was taken with one set of coefficients and held
values.

**Lane parts.** At instant j, every tap t = -96 to 96 contributes to lane
l = (j + t) mod 16. With y' = (y_s[j+t] + 2) >>> 2 and d' = (d[j+t] + 2) >>> 2,
each signed digit of g[t] adds the term ((s_r y') << e_r + 32) >>> 6 to the
sum of lane l for u, and the same term of d' for v. Then:

* u_k = (sum of lane k's terms for u + 8) >>> 4, and v_k likewise
* u = u_0 + ... + u_15, 21-bit signed
* u'_k = (u_k + 128) >>> 8, 10-bit signed, and v'_k = (v_k + 128) >>> 8,
  12-bit signed

These widths hold for every input (abs(u) <= 906,276, abs(u'_k) <= 287,
abs(v'_k) <= 1145, from the magnitudes of the taps), so nothing saturates
before the sums. u keeps the lane parts before their rounding.

The lane parts are formed on an aligned history of y' and d' in which every
tap reads a fixed register, so no tap operand has a multiplexer. The history
is aligned to the lower instant of a beat, lane p mod 8, so it advances by 17
samples a beat and by 9 when p mod 8 wraps to 0. Each stage chooses between
those two sources and an advance of 16 samples, which keeps the history's
lane offset while it re-phases in the first beats of a window, and only the
stages that take the newest beats choose among more offsets. The terms are summed per class of t mod 16, and a
lane part is one of these sixteen class sums, rotated by the instant's lane.
This structure is not visible at the ports.

**Sums.** Over the N instants of the window:

* B_k = sum of 256 u u'_k and C_k = sum of 256 u v'_k, 56-bit, where the
  products of a beat's two instants enter as one term
* the Nyquist sums A = sum of (-1)^j u, A_k = sum of 256 (-1)^j u'_k and
  A'_k = sum of 256 (-1)^j v'_k, exact (at most 46 bits), where (-1)^j is
  +1 on even lanes and -1 on odd ones

**Moments.** On the N / 16 instants with floor(i / 16) mod 16 = i mod 16,
the lane parts are transformed for every pattern m = 1 to 8:

* Z_m = ((sum over k of 256 u'_k C[mk] + 2^13) >>> 14) + i ((-sum over k of
  256 u'_k S[mk] + 2^13) >>> 14), and W_m the same of 256 v'_k, with
  C[n] and S[n] the twiddles of n mod 16 below
* P0_m += abs(Z_m)^2, P1_m += Z_m conj(W_m) (real and imaginary part each),
  P2_m += abs(W_m)^2, every sum 56-bit

A sum of B, C or the moments that leaves the 56-bit range stops on the bound
that it crossed and takes no further terms in that window.

.. list-table::
   :header-rows: 1

   * - n
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - C[n] = round(2^14 cos(2 pi n / 16))
     - 16384
     - 15137
     - 11585
     - 6270
     - 0
     - -6270
     - -11585
     - -15137

C[n + 8] = -C[n], S[n] = C[(n + 12) mod 16], so S[4] = 16384.

The window's B_k, C_k, Nyquist sums, moment sums and N go to the solver with
the readout bank. B_k and C_k are also read as OOB_B and OOB_C.

Loops
-----

The loops run once per completed window on the readout bank. Below, M_k is
SUM_k, A_k is POWER_k, S_k is SENS_k, and w is the window's WIN_LOG2.

Calibration mode
~~~~~~~~~~~~~~~~

CAL_CTRL.MODE selects the calibration mode in both variants, as it stands in
the configuration in effect when the loops run on a completed window:

.. list-table::
   :header-rows: 1

   * - MODE
     - mode
     - gain and skew
   * - 0
     - statistics-only
     - the gain loop and the skew loop below, on in-band statistics
   * - 1 (reset), 3
     - hybrid
     - the out-of-band solver, with the in-band errors for the patterns that
       fall back
   * - 2
     - out-of-band-only
     - the out-of-band solver, and no step for the patterns that fall back

The offset loop is the same in every mode. The solver needs the input to stay
below 3.2 GHz, because a signal between 3.2 GHz and Nyquist passes G and is
taken for a mismatch image. The solver also needs input of its own in the
band of every pattern, spread widely enough in frequency to resolve that
pattern's gain from its skew (see Fallback tests). A pattern whose band
holds input that does not resolve it falls back alone. A band that holds
almost no input, as on a tone, or one dominated by a strong tone makes every
pattern fall back, so hybrid mode behaves as statistics-only mode there.
Pattern 1's band takes input from 2.75 to 3.2 GHz. Without input up to
3.2 GHz pattern 1 falls back and keeps skew errors of a few hundred fs, so
the residual-skew figure needs input that reaches 3.2 GHz.

Integrators
~~~~~~~~~~~

Each offset and gain coefficient is the top of an integrator with 12 fraction
bits:

.. list-table::
   :header-rows: 1

   * - integrator
     - width
     - coefficient
   * - offset I_k
     - 24-bit signed
     - I_k >>> 12
   * - gain G_k
     - 28-bit signed
     - G_k >>> 12

Every integrator saturates at its own range instead of wrapping, and a
saturation sets INT_LIMIT. A commit or calibration restart loads an integrator
with the coefficient shifted left by 12 (fraction zero).

Step, gear and leak
~~~~~~~~~~~~~~~~~~~

Each loop has a step exponent e, a gear counter and a leak shift. The step is
2^e integrator LSBs. On reset, calibration restart, and a commit that lands the
loop's STEP or GEAR register, e is set to START_EXP and the gear counter to 0.
After every window in which the loop advances (at least one of its lanes is
qualified, see below), the gear counter increments. When it reaches
GEAR_WINDOWS, it returns to 0 and e decrements, unless e <= FINAL_EXP. With
GEAR_WINDOWS = 0 the step stays at START_EXP. The gear is *final* when
e <= FINAL_EXP.

A qualified lane's integrator is updated as

  I <- sat(I - leak(I) + sign x 2^e)

with leak(I) = I >>> LEAK_SHIFT, or 0 when LEAK_SHIFT is 0, and sign in
{-1, 0, +1}. A lane that is not qualified keeps its integrator, does not leak,
and does not move the gear.

Offset loop
~~~~~~~~~~~

For lanes k = 1 to 15, sign = sgn(M_k - M_0), so each lane is driven to the
mean of lane 0. Lane 0 is updated only when DC_REMOVE is set, with
sign = sgn(M_0). Without DC_REMOVE lane 0's offset moves only by commits and
restarts.

Gain loop
~~~~~~~~~

With P_k = A_k - floor(M_k^2 / 2^w), the AC power of lane k times W (exact,
M_k^2 computed without rounding, and never negative), lanes 1 to 15 use
sign = -sgn(P_k - P_0).
Lane 0 is never driven by its own error. After the update, on every window in
which the gain loop advanced, the midrange m = (max G + min G) >>> 1 over all
sixteen lanes is subtracted from all sixteen gain integrators (saturating).
A common gain is not an interleaving error, and re-centering leaves each lane
about half the coefficient range. The gain loop runs in statistics-only mode.

Qualification
~~~~~~~~~~~~~

The freeze reasons are evaluated on every completed window, whether or not the
loops are enabled. Each reason that holds sets its status bit and increments
its 16-bit saturating counter once per window, at the latest on the decision
cycle of the window's update. INT_LIMIT from an update is set by the same
cycle, and UPDATE_DROPPED on the stop cycle that drops the update.

.. list-table::
   :header-rows: 1

   * - reason
     - holds when
   * - FRZ_OVR
     - OVR_k > 0 for some lane
   * - FRZ_SAT
     - some accumulator of some lane saturated
   * - FRZ_POWER
     - sum of P_k < PWR_FLOOR << w
   * - FRZ_SENS
     - sum of S_k < (sum of P_k) >> SENS_SHIFT
   * - FRZ_MEAN_SPREAD
     - max M_k - min M_k > MEAN_SPREAD << w
   * - FRZ_PWR_SPREAD
     - max P_k - min P_k > (max P_k) >> PWR_SPREAD_SHIFT
   * - FRZ_OFS_DELTA
     - the offset gear is final, a previous value is held, and for some lane
       k = 1 to 15, abs(dm_k - dm'_k) > OFS_DELTA << w
   * - FRZ_GUARD
     - MODE is not statistics-only and the sum of OOB_B_k over the lanes
       (exact) > sum of P_k

FRZ_GUARD compares the energy of the residual u with the total AC power.
Both are in the scale of the statistics, in which a signal that G passes
whole gives a ratio of about 32, so the rule holds when a signal of more than
about 1/32 of the input power lies between 3.2 GHz and Nyquist. Mismatch
images at the largest injected errors stay below 0.02, and a -1 dBFS tone at
3.25 GHz gives about 2. The solver would take such a signal for images. Its
status bit is 21 and its counter GUARD_COUNT sits at 0x074.

The maxima and minima of the spread rules are taken over the lanes with
OVR_k = 0 (with no such lane both spreads are zero), so a lane stuck at a rail
freezes only the loops that read it.

Here dm_k = M_k - M_0 and dm'_k is its value on the last window in which the
offset loop advanced. The previous values are stored on every window in which
the offset loop advances, and are forgotten on reset, calibration restart and
every commit landing. A weak tone at a multiple of fs/16 moves the lane means
against each other at once, far more than a converged offset loop does, and
this rule keeps the loop from cancelling such a tone.

A lane is qualified for a loop when the loop is enabled and none of its freeze
conditions hold:

.. list-table::
   :header-rows: 1

   * - loop and lane
     - frozen by
   * - offset, lane k >= 1
     - FRZ_MEAN_SPREAD, FRZ_OFS_DELTA, OVR_k or OVR_0 > 0, SUM flag of lane k or 0
   * - offset, lane 0 (DC_REMOVE only)
     - FRZ_MEAN_SPREAD, FRZ_OFS_DELTA, OVR_0 > 0, SUM flag of lane 0
   * - gain, lane k >= 1, statistics-only
     - FRZ_POWER, FRZ_PWR_SPREAD, FRZ_MEAN_SPREAD, OVR_k or OVR_0 > 0, SUM or
       POWER flag of lane k or 0
   * - gain and skew, every lane, hybrid and out-of-band-only
     - see Out-of-band solver

A tone at a multiple of fs/32 folds onto DC or onto Nyquist in every lane, so
each lane sees a different constant or alternating value, and the spread rules
freeze the loops that would otherwise fit it. A tone close to a multiple of
fs/16 aliases to a slow sinusoid in every lane, and a window holds only a few
of its periods. The lane means then spread, and the power of each lane is off
by a few percent, so the mean spread freezes the gain loop as well.

Update values
~~~~~~~~~~~~~

An update event carries, for every lane, offset I_k >>> 12 and gain
G_k >>> 12, and the skew coefficient c_k held by the trim.

Skew loop
~~~~~~~~~

The skew loop runs in statistics-only mode in both variants. In the corrector it integrates
the total skews T_k = q_k Q + c_k held by the trim, with the 12 fraction bits
of c as the integrator fraction, so one integrator LSB is 2^-12 of a skew
coefficient LSB. In trim-only it moves the DTC codes directly, as described
under Trim-only skew loop.

Skew error
^^^^^^^^^^

D_k is MSD_k, which grows with the gap between lane k-1 and lane k (lane 0
pairs with lane 15 of the previous beat). A lane sampled late by t widens its
gap to the previous lane by t and narrows its gap to the next lane by t, so
D_k rises and D_{k+1} falls. Summed from lane 1 to lane k, the deviations of
the D from their mean telescope to a figure proportional to the skew of
lane k against lane 0. For lanes k = 1 to 15:

* Dm = (D_0 + D_1 + ... + D_15) >> 4, 56-bit unsigned (the sum takes 60 bits)
* E_k = sum over i = 1 to k of (D_i - Dm), 60-bit signed

E_k is exact. It cannot overflow, because abs(E_k) < 15 x 2^55, so no
saturation is applied. E_k > 0 means that lane k samples late against lane 0
and needs a larger T (a higher code). The errors can be formed serially, one
lane a cycle, with no divider: one pass sums the sixteen D, and a second
forms E_k = E_{k-1} + D_k - Dm from E_0 = 0.

On every completed window the loop hands E_k and S_k (SENS_k) of lanes 1 to
15 to the trim, together with the window's qualification.

Qualification
^^^^^^^^^^^^^

The skew loop is qualified on a window when all of the following hold:

* SKEW_EN is set, and in trim-only TRIM_EN is set as well
* the gain gear is final (as it stood before the window's own gain update),
  or GAIN_EN is clear
* none of FRZ_OVR, FRZ_SAT, FRZ_POWER, FRZ_SENS, FRZ_PWR_SPREAD and
  FRZ_MEAN_SPREAD holds

Qualification covers lanes 1 to 15 together. Dm takes the MSD of every lane,
so an overrange sample on any lane spoils the error of every lane, and so
does a saturated accumulator. A gain error reads as a false skew in the MSD
detector, so the skew loop waits for the gain loop to settle instead of
running away with its coarse steps.

A window on which the loop is not qualified changes nothing in it. No T or
code moves, nothing leaks, the skew gear does not advance, there is no
re-centering, and the per-lane state of the trim-only skew loop keeps its
values. The handover of the corrector is decided on every update whatever
the loop does.

Corrector
^^^^^^^^^

In integrator units T_k is 32-bit signed, the 20 integer bits of the SKEW
register and the 12 fraction bits of c. On a qualified window every lane
k = 1 to 15 is updated as T_k <- sat32(T_k - leak(T_k) + sgn(E_k) x 2^e),
with the step, gear and leak of
SKEW_STEP and SKEW_GEAR, and the loop advances its gear. Lane 0 is never
driven by its own error.

After the lane updates the midrange m = (max T + min T) >>> 1 over all
sixteen lanes, taken on the saturated values, is subtracted from every T_k,
again saturating at 32 bits. Then each lane's c is clamped to
[-32768, 32767] around its present code, which sets INT_LIMIT when it acts.

Out-of-band solver
~~~~~~~~~~~~~~~~~~

In hybrid and out-of-band-only mode the solver replaces the gain loop and
the skew loop of statistics-only mode in both variants. The offset loop is
the same in every mode. The solver runs once per completed window whose
update is not discarded by a restart, on the readout bank, and works on lane
patterns m = 1 to 8 instead of lanes. Each real degree of freedom (real and
imaginary part for m = 1 to 7, real part for m = 8) takes a sign step of its
loop's gear in the direction of the Newton step of the residual energy.

Below, bitlen(v) is the bit length of abs(v), and the normalizing shift of a
set of values to b bits is max(0, L - (b - 1)) with L the largest bitlen in
the set. Every shift right is arithmetic (a floor), and the DFT of a lane
vector x at pattern m is X_m = ((sum of x_k C[mk] + 2^13) >>> 14) + i ((-sum
of x_k S[mk] + 2^13) >>> 14), with the twiddles of Solver statistics.

**Freezes.** Gain is frozen when GAIN_EN is clear or any of FRZ_OVR,
FRZ_SAT, FRZ_POWER, FRZ_PWR_SPREAD, FRZ_MEAN_SPREAD and FRZ_GUARD holds. Skew
is frozen by the same freeze reasons (GAIN_EN clear does not freeze it) and
by FRZ_SENS. An overrange on any lane freezes both on every lane, because the
clipped samples enter every pattern. FRZ_SAT includes flags 4 and 5 of the
solver statistics.

**Moment average.** The loop keeps a leaky average of each pattern's four
moment sums (56-bit) and a count n of windows averaged (8-bit, saturating at
255). A window with no overrange on any lane and neither flag 4 nor 5 enters
it: the first after a clear loads the average, and every later one moves it
by (window - average) >>> s with s = min(MOMENT_LEAK, bitlen(n)), n taken
before the window is counted. Reset, calibration restart and a commit that
lands CAL_CTRL clear the average and n.

**Fallback tests.** For each pattern the four averaged sums are brought to
24 bits by their own normalizing shift s_m, giving p0, p1 = p1r + i p1i and
p2, and det = p0 p2 - p1r^2 - p1i^2. Over the eight patterns, S0 and S2 are
the sums of the averaged P0_m and P2_m, and C0 and C2 are the same sums
with each term capped at an eighth of its total:

  C0 = sum over m of min(P0_m, S0 >> 3), C2 = sum over m of min(P2_m, S2 >> 3)

All four are 59-bit unsigned, and the averaged sums enter them as 56-bit
unsigned values. With sigma_m = min(C0 >> s_m, 2^31 - 1), pattern m is

* *conditioned* when p0 p2 > 0 and det >= (p0 p2) >>> max(0, DET_SHIFT - Q[m])
* *resolved* when p2 > 0 and det >= (p2 sigma_m) >>> max(0, DET_SHIFT - R[m])

with Q[m] and R[m] from the table below. A pattern is *solved* when all of
the following hold, and falls back otherwise:

* the average has been loaded and n >= WARM_UP, where n counts the present
  window when it enters the average
* every pattern m' = 1 to 8 is conditioned
* every pattern's band holds input: for each m' = 1 to 8, the averaged
  P0_m' >= S0 >> 7
* pattern m is resolved
* the averaged P2_m >= C2 >> P2_SHIFT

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
   * - Q[m]
     - 3
     - 4
     - 4
     - 4
     - 4
     - 4
     - 4
     - 4
   * - R[m]
     - 0
     - 2
     - 2
     - 3
     - 4
     - 5
     - 7
     - 9

The conditioning and band tests are common to all patterns, so either every
pattern passes them or every pattern falls back. The resolution and P2 tests
are each pattern's own. The solve assumes that no pattern's regressors
correlate with another's, and the mismatch images correlate them at the
level of the mismatch. While a band holds input that resolves its pattern,
that correlation only slows the solve, because it shrinks with the errors.

det / p2 is the power of the pattern's gain regressor that its skew
regressor does not explain, and sigma_m is the power of every band at the
same scale. A band whose own input leaves det / p2 near the level of the
image correlation steers its pattern along the direction that the input
cannot see, and gain and skew walk away. The resolution test keeps such a
pattern out of the solve alone. The caps keep a tone that dominates one or
two bands from raising the threshold of the others.

det / (p0 p2) measures the spread of frequency over the input of the band.
A tone adds a rank-one term to M_m, which leaves det near its value without
the tone but lowers det / (p0 p2) as the tone grows. A tone strong enough to
take a band below 2^-11 (2^-12 for pattern 1) leaves images that pull every
pattern, so the conditioning test makes every pattern fall back.

White noise flat to 3.0 GHz and stopping at 3.2 GHz gives det / (p0 p2) of
about 2^-10.1 for pattern 1, 2^-7.7 to 2^-2.8 for patterns 2 to 7 and 1 for
pattern 8, and det / (p2 sigma_m) of about 2^-14.2 for pattern 1, 2^-10.5,
2^-10.0, 2^-9.4, 2^-8.5, 2^-7.4 and 2^-5.6 for patterns 2 to 7, and 2^-2.8
for pattern 8. At the reset DET_SHIFT of 15 the conditioning thresholds lie
1.9 bits or more under these, and the resolution thresholds 2.4 to 3.2 bits
under them for patterns 2 to 8 and 0.8 bit under for pattern 1, whose band
is the narrowest in relative terms. A -10 dBFS tone at 1.3 GHz over such
noise of 300 LSB rms takes pattern 5 to 2^-9.2 and leaves every pattern
solved.

A single tone fills the bands of at most three patterns and leaves the
others below 2^-7 of S0, so the band test makes every pattern fall back.
Several tones can fill every band. A band that holds one tone then fails
its conditioning test or stays 0.8 bit or more under its resolution
threshold, except pattern 8, which is real and is resolved by one tone.
Pattern 1 takes input from 2.75 to 3.2 GHz. Noise that is flat to 2.8 GHz
and stops at 3.0 GHz leaves it at 2^-15.2 to 2^-15.6 of the resolution
test, so pattern 1 falls back while the others are solved, and noise that
stops at 2.9 GHz leaves its band below 2^-7 of S0, so every pattern falls
back. While the band test passes, C0 >> s_m stays below 2^30, so the
saturation of sigma_m changes no outcome.

**Gradient.** For every lane, b_k = N B_k - A A_k and c_k = N C_k - A A'_k,
exact. If any of them reaches 2^69 in magnitude, gain and skew are frozen for
the window. Each is shifted right by bitlen(N) + 1, and then all 32 by one
common normalizing shift to 24 bits. These B'_k and C'_k are N times the
gradient of the energy of u without its Nyquist component, scaled. A lane
offset pattern m = 8 is a tone at Nyquist that G passes, and the Nyquist sums
keep it out of the gradient.

**Signs.** For a solved pattern, b_m and c_m are the DFTs of B' and C' with
each part saturated to 28 bits, and with p1 of the tests:

* e_G = p2 b_m - p1 c_m
* e_T = p0 c_m - conj(p1) b_m

each part saturated to 56 bits. These are det(M_m) times the Newton step
of gain and of total skew, so their signs are the signs of the step. The
gain signs are sgn(Re e_G) and sgn(Im e_G), the skew signs sgn(Re e_T) and
sgn(Im e_T), and both imaginary signs are 0 at m = 8.

A pattern that falls back takes no step in out-of-band-only mode. In hybrid
mode it takes its gain signs from the DFT of V_k = P_k - P_0 (the AC powers
of the gain loop, brought to 24 bits by their own normalizing shift), with
the signs of the real and imaginary parts as above. It takes skew signs from
the DFT of the running-sum errors E_k of the skew loop (E_0 = 0, brought to
24 bits by their own shift) only when GAIN_EN is clear or the gain exponent,
as it stood before the window's own gain update, is at most FINAL_EXP of
GAIN_STEP plus GEAR_SLACK, and no skew step before.

**Inverse transform.** The steps of lane k are

  s_k = ((sum over m = 1..8 of (sr_m C[mk] - si_m S[mk])) x 2^e) >>> 14

with sr_m and si_m the real and imaginary signs of one loop and e its gear
exponent. Then s_0 is subtracted from every s_k, so lane 0 is never driven by
its own error.

**Wanted values.** The loop keeps a wanted gain WG_k and a wanted total skew
WT_k per lane, 36-bit signed, in integrator units. At the start of every
solve, a lane's wanted value is loaded from the applied one (the gain
integrator G_k, or the trim's T_k) when the wanted values are cleared or the
applied value differs from the one the last solve wrote. Reset, calibration
restart and a commit that lands CAL_CTRL clear them.

**Gain update.** When gain is not frozen and at least one pattern has gain
signs (a solved pattern, or any pattern in hybrid mode), for lanes 1 to 15
WG_k <- sat36(WG_k - leak(WG_k) - s_k), with LEAK_SHIFT of GAIN_STEP. Then the
midrange (max WG + min WG) >>> 1 over the sixteen lanes is subtracted from
every WG_k (sat36), and G_k <- sat28(WG_k). The gain gear advances.

**Skew update.** When SKEW_EN is set (and TRIM_EN in trim-only), skew is not
frozen and at least one pattern has skew signs, for lanes 1 to 15
WT_k <- sat36(WT_k - leak(WT_k) + s_k), with LEAK_SHIFT of SKEW_STEP. Then
the midrange of the sixteen WT_k is subtracted (sat36), and every lane's T is
loaded as T_k <- sat32(WT_k), with c_k + fraction = sat28(T_k - q_k Q 2^12),
so c stays in [-32768, 32767] around the present code. The skew gear
advances, and the handover of the update is decided as under Handover, in
both variants.

Any saturation in the two updates sets INT_LIMIT.

**Held values.** After the updates, on every solve, frozen or not, the loop
records the applied G_k and T_k as written and forms the held values of each
lane, hg_k = sat16((WG_k - G_k) >>> 12) and ht_k = sat16((WT_k - T_k) >>> 12).
The statistics path applies them from the next window's first beat, so the
statistics see every lane as if the loop's whole correction had been applied.
A lane is *held* when WG_k differs from G_k or WT_k from T_k.

**Status.** SOLVER_STATUS holds the FALLBACK bits (bit m set when pattern m
fell back) and the HELD bits (bit 16 + k for lane k) of the last solve. From
the cycle after the window's last beat to the decision cycle of its update,
the FALLBACK bits, and the HELD bit of each lane, may each read the old or
the new value.

In statistics-only mode the solver is idle. SOLVER_STATUS, the moment
average, the wanted values and the held values keep what they hold.

Trim
----

The trim keeps for every lane the DTC code q, the digital coefficient c and the
fraction of c (12 bits), so that T = q Q + c. Changing Q by a commit keeps q and
c and so recomputes T. Every change of c or q is clamped so that c stays in
[-32768, 32767], which keeps the digital correction from saturating and makes
every future handover move c by exactly Q. A clamp sets INT_LIMIT.

When a commit lands on a lane with its total skew or DTC code dirty:

* q' = the committed code if DTC is dirty, else the present code
* Q' = the committed Q if TRIM_Q is dirty, else the present Q
* T' = the committed T if SKEW is dirty, else the present q Q + c
* c' = clamp(T' - q' Q', -32768, 32767), with its fraction cleared

A committed DTC code is strobed as described under Commits, and c' lands with
the commit. In trim-only c is kept and read back but has no effect on the
output.

Handover
~~~~~~~~

When TRIM_EN is set, in the corrector in every mode and in trim-only in
hybrid and out-of-band-only mode, every update moves DTC codes where the
digital part has grown too large. On the update's decision cycle
X - L_apply - 3, for every lane with abs(c_k) > TRIM_WIN (c_k taken after the
window's skew updates), s = sgn(c_k):

* if q_k + s is within [-64, 63], then q_k <- q_k + s and c_k <- c_k - s Q, so
  T_k does not change
* otherwise the lane keeps its code, c_k stays clamped, and TRIM_LIMIT is set
  on cycle X - L_apply - 1, two cycles after the decision

A lane takes at most one step per update. Its DTC is strobed with the new code
at E_{X - L_apply}, and the new c lands with the update on X, so analog plus
digital skew is constant across the handover. Software must keep TRIM_WIN
above Q / 2. With a smaller window a step leaves abs(c) above TRIM_WIN, and the
lane steps again on the next update.

A skew update that is dropped by a schedule stop still moves T, but no
handover is decided for it. The next update that lands decides handovers on
the values it carries.

Trim-only skew loop
~~~~~~~~~~~~~~~~~~~

This loop runs in trim-only in statistics-only mode. In the other modes
trim-only's codes follow T_k by the handover rule, and c_k acts on its
statistics path only. In trim-only the DTC is the whole skew correction, so
every code change is an uncompensated step of about 50 fs at the output. The
loop therefore moves a
lane's code by at most one per update, toward the sign of its error, until
the sign reverses. It then keeps whichever of the two codes gave the smaller
error, and holds that code until the error has kept one sign for TRIM_HOLD
windows and has grown past the error recorded at the other code. SKEW_STEP,
SKEW_GEAR, TRIM_WIN and the handover are not used in trim-only.

Each lane k = 1 to 15 holds the following state. Lane 0 has none, and its code
moves only by re-centering and commits.

.. list-table::
   :header-rows: 1

   * - field
     - width
     - meaning
   * - phase
     - 1
     - seek or hold
   * - valid
     - 1
     - a record is held
   * - r
     - 1
     - the record belongs to code q + r, r = +1 or -1
   * - e_r
     - 60, signed
     - E_k of the window recorded
   * - s_r
     - 56, unsigned
     - S_k of the window recorded
   * - run sign
     - 1
     - sign of E_k in the present run of windows
   * - run count
     - 8
     - windows in the present run, saturating at 255

Because the record is tied to the code next to the present one rather than to
a code value, re-centering leaves every lane's state as it is.

For a window with error e = E_k and sensitivity s, the window is *smaller*
than the record when abs(e) s_r < abs(e_r) s, and has *grown past* it when
abs(e) s_r > abs(e_r) s. Both products are exact unsigned values below 2^114.
Cross-multiplying normalizes each error by its own S_k, so a change of signal
level between the two windows does not decide the choice.

Decision
^^^^^^^^

The loop decides on the decision cycle X - L_apply - 3 of the update that
window j carries to X, from the E_k, S_k and qualification of window j. On a
qualified window each lane k = 1 to 15, with g = sgn(E_k), does the following.

In seek:

* g = 0: nothing changes
* no record is held, or g = -r (the error still points away from the
  recorded code): record e and s, set r = -g and step q by g
* g = r (the sign has reversed): the bracket is found between q and q + r.
  If the window is smaller than the record or equal to it, the lane keeps q
  and its record. Otherwise it steps q by g back to the recorded code, records
  e and s, and sets r = -g. Either way it enters hold with the run count at 0.

In hold, a window *counts* when g is not 0 and the window has grown past the
record. A window that does not count clears the run count. A window that
counts with g equal to the run sign increments the run count, and one with
the other sign starts a new run with that sign and a count of 1. When the
run count has then reached TRIM_HOLD (TRIM_HOLD = 0 acts as 1), the lane
steps q by g, records e and s, sets r = -g, clears the run count and returns
to seek. From there it goes on stepping while the error points away from the
code it left, so it follows a skew that has moved past the next code.

A lane holds while its error stays inside the error recorded on the other
side, so noise at the best code does not move it. A sign reversal that noise
causes during seek can leave a lane one code from the best one until its
error grows past the record.

After the lane steps, the codes of all sixteen lanes are re-centred:

* if max q + min q >= 2, every code decrements by one
* if max q + min q <= -2, every code increments by one

A lane step that would take q outside [-64, 63] is not taken. The lane keeps
its code, phase and record, its run goes on counting, and TRIM_LIMIT is set on
cycle X - L_apply - 1, two cycles after the decision.
Re-centering never leaves the range, because a decrement needs
min q >= -61 and an increment needs max q <= 62.

Every lane whose code differs after the decision is strobed with its new code
at E_{X - L_apply}, and the DTC applies it from X on, so each window is
measured with one set of codes. The loop does not change c. ACT_TRIM reads
q and c, and ACT_SKEW reads q Q + c, so T moves by Q with every code step.

Events
^^^^^^

* A window on which the loop is not qualified, or whose update is dropped
  by a schedule stop, takes no decision. No code moves, and every lane's
  state, run included, stays as it was.
* A commit that lands a lane's SKEW or DTC returns that lane to seek with no
  record and a run count of 0, on its landing cycle. Other commits leave the
  state alone. A committed TRIM_HOLD applies from the next decision on.
* Calibration restart on cycle t returns every lane to seek with no record
  and a run count of 0, after any decision taken on t. The codes stay and are not strobed, and c is recomputed as
  described under Calibration restart.
* A hardware reset sets every code to 0, strobed at E_1, and every lane to
  seek with no record.

SKEW_EN and TRIM_EN must both be set for the loop to act. Clearing either
holds every code and every lane's state.

Commits
-------

Software writes shadow registers and then arms a commit at a 64-bit sample
index N. Let n = floor(N / 16) and f = N mod 16.

Shadows and dirty bits
~~~~~~~~~~~~~~~~~~~~~~

The per-lane OFS, GAIN, SKEW and DTC registers and the calibration
configuration registers (CAL_CTRL to SOLVER_CFG) are shadowed. A write with at
least one byte strobe sets the register's dirty bit, whatever the value. Only
dirty registers land, so committing one setting never reloads coefficients
the loops have moved.

Arming and refusal
~~~~~~~~~~~~~~~~~~

Writing COMMIT_CTRL with ARM arms a commit at N = {COMMIT_N_HI, COMMIT_N_LO}.
Writing it with NOW arms a commit at
N = 16 (now + 1024 + L_apply + 8), and N is written into COMMIT_N_LO and HI.
The firing cycle is F = n - L_apply - 8.
An ARM or NOW access is refused, with PSLVERR, the status bit COMMIT_REFUSED
and no other effect, when:

* a commit is already armed or fired and not yet landed
* F - now < 1024, taken as a signed 60-bit difference (the minimum lead)
* more than one of ARM, NOW and CANCEL is set (this refuses a CANCEL too)
* a realignment happened on cycle t-4, t-3 or t-2, where t is the cycle the
  access acts on

A realignment on cycle t-1 comes too late for the response. It cancels the
commit that the ARM or NOW access arms on cycle t, so no commit is ever armed
against a counter that has just jumped. The access completes without PSLVERR
(a NOW still writes its N into COMMIT_N_LO and HI), the commit never fires and
does not stop the schedule, and COMMIT_CANCELLED is set and its counter
incremented on cycle t.

A write of COMMIT_CTRL with none of the three bits does nothing. Writing
COMMIT_CTRL with CANCEL cancels an armed commit that has not fired.
This sets COMMIT_CANCELLED and increments its counter. CANCEL with no armed
commit, or after firing, does nothing.

Schedule stop
~~~~~~~~~~~~~

While the commit waits, calibration goes on. On the first cycle c, from the
arming cycle on, with cyc(c) - (F - 1024) >= 0 (signed), the window schedule
stops, as defined under Calibration windows. Any update that still lands then
does so before F.

A firing cycle therefore never meets a handover decision or a handover
strobe. The last update that can still land after the stop is decided and
strobed by about F - 1022, and the next decision comes only after the commit
has landed and the schedule has restarted.

Firing and landing
~~~~~~~~~~~~~~~~~~

The commit fires on the first cycle c, from the arming cycle on, with
cyc(c) - F >= 0 (signed), which is F itself. The dirty shadows are taken as
they stand at the end of cycle F, so a shadow write that acts on cycle F or
earlier is part of the commit, and one that acts on F + 1 or later belongs to
the next commit and keeps its dirty bit. The dirty bits of the shadows taken
clear at the end of cycle F + 1, so a read acting on F + 2 still shows them.

The commit lands on sample N:

* lanes f to 15 switch on input cycle n and lanes 0 to f-1 on cycle n+1
* DTC codes of dirty lanes are strobed at E_{n - L_apply} for lanes f to 15
  and E_{n + 1 - L_apply} for lanes 0 to f-1
* TUSER ``commit`` is set on cycle n, and on cycle n+1 when f is not 0
* the calibration configuration takes effect on the last landing cycle
  (n, or n+1 when f is not 0), and COMMIT_LANDED is set on the cycle after it
* offset and gain integrators of dirty lanes take the committed values, and
  a loop whose STEP or GEAR register landed restarts its gear
* a landed CAL_CTRL, whatever its value, clears the solver's moment average,
  its wanted values and its held values
* the window schedule restarts on the cycle after the last landing cycle

A realignment or a CANCEL acting on any cycle up to and including F cancels
the commit, which then does not fire. A cancelled commit that had stopped the schedule restarts it
1024 cycles after the cancelling cycle. A commit that has fired always
completes, whatever the counter does afterwards.

Calibration restart
-------------------

Writing CTRL with CAL_RESTART on cycle t returns the calibration to its
committed values:

* the schedule stops on cycle t and restarts at t + 1024
* the offset and gain integrators reload the values last committed for each
  lane (0 after reset), each loop's gear restarts, and the previous offset
  differences are forgotten
* the solver's moment average, wanted values and held values are cleared
* each lane's c is recomputed as clamp(T'' - q Q) with the present q and Q,
  where T'' is the T' of the last commit that landed the lane's SKEW or DTC
  (0 after reset)
* the window that starts at t + 1024 carries these values as an ordinary
  update event

CAL_RESTART is refused with PSLVERR and RESTART_REFUSED while a commit is armed
or fired.

A window that completed before cycle t still counts its freeze reasons, but
its integrator update is discarded.

Registers
---------

All registers are 32 bits wide at word addresses. Unused bits read as zero and
ignore writes. An access to an address not in the map, or a write to a
read-only register, completes with PSLVERR, writes nothing, and sets APB_ERR.
Reads of unmapped addresses return zero.

Most accesses complete without wait states. Every read in the active
coefficient block (0x200 to 0x2FF) and the statistics block (0x400 to 0x7FF)
takes exactly one wait state, including reads of unmapped words there, which
end with PSLVERR. Writes to those blocks end with PSLVERR without a wait state.
Writes to COMMIT_CTRL take exactly three.

A 64-bit value is read low word first. Reading any LO word of TB_COUNT,
SYSREF_CAPT, SNAP_FIRST or a statistic loads one shared high-word latch with
the high half of the same 64-bit value whose low half it returns. Reading any
HI word of those returns the latch.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ID
     - RO
     - 0x42444C01
     -
   * - 0x004
     - VARIANT
     - RO
     - 0 or 1
     - [0] TRIM_ONLY
   * - 0x008
     - CTRL
     - W
     - 0
     - [0] CAL_RESTART (reads 0)
   * - 0x00C
     - STATUS
     - RW1C
     - 0
     - sticky bits, see the status table
   * - 0x010
     - IRQ_EN
     - RW
     - 0
     - [20:0] one enable per status bit
   * - 0x014
     - WINDOW_COUNT
     - RO
     - 0
     - completed windows, wraps at 2^32
   * - 0x018
     - L_APPLY
     - RW
     - 0
     - [6:0] analog apply latency in cycles
   * - 0x020, 0x024
     - TB_COUNT_LO, HI
     - RO
     - 0
     - idx(t-2) for a read acting on cycle t (0 for t = 1)
   * - 0x028
     - SYSREF_CTRL
     - RW
     - 0
     - [1:0] MODE, [4] ARM (used in one-shot mode, cleared at the end of the
       cycle after the realignment it causes)
   * - 0x02C
     - SYSREF_PERIOD
     - RW
     - 64
     - [23:0] P, cycles
   * - 0x030, 0x034
     - RELOAD_LO, HI
     - RW
     - 0
     - realignment value, low four bits stored but ignored
   * - 0x038, 0x03C
     - SYSREF_CAPT_LO, HI
     - RO
     - 0
     - idx of the last rising edge, without realignment
   * - 0x040
     - MARKER_SHIFT
     - RW
     - 16
     - [5:0], 4 to 63
   * - 0x050, 0x054
     - COMMIT_N_LO, HI
     - RW
     - 0
     - commit sample index N
   * - 0x058
     - COMMIT_CTRL
     - RW
     - 0
     - write: [0] ARM, [1] NOW, [2] CANCEL; read: [0] armed (armed and not
       yet fired), [1] fired (fired and not yet landed on every lane), [2]
       stopped (set by reset and on a commit's stop cycle, cleared when the
       next window starts)
   * - 0x060
     - DIRTY_OFS
     - RO
     - 0
     - [15:0] dirty bit per lane
   * - 0x064
     - DIRTY_GAIN
     - RO
     - 0
     - [15:0]
   * - 0x068
     - DIRTY_SKEW
     - RO
     - 0
     - [15:0]
   * - 0x06C
     - DIRTY_DTC
     - RO
     - 0
     - [15:0]
   * - 0x070
     - DIRTY_CFG
     - RO
     - 0
     - [14:0] bit i for the configuration register at 0x080 + 4i
   * - 0x074
     - GUARD_COUNT
     - RO
     - 0
     - [15:0] saturating count of FRZ_GUARD windows
   * - 0x078
     - SOLVER_STATUS
     - RO
     - 0
     - [8:1] FALLBACK, bit m for pattern m, [31:16] HELD, bit 16 + k for
       lane k, of the last solve
   * - 0x080
     - CAL_CTRL
     - shadow
     - 0x0C2F
     - [0] OFS_EN, [1] GAIN_EN, [2] SKEW_EN, [3] TRIM_EN, [4] DC_REMOVE, [6:5]
       MODE, [12:8] WIN_LOG2
   * - 0x084
     - OFS_STEP
     - shadow
     - 0x00000812
     - [4:0] START_EXP, [12:8] FINAL_EXP, [20:16] LEAK_SHIFT
   * - 0x088
     - OFS_GEAR
     - shadow
     - 8
     - [15:0] GEAR_WINDOWS
   * - 0x08C
     - GAIN_STEP
     - shadow
     - 0x00000C15
     - as OFS_STEP
   * - 0x090
     - GAIN_GEAR
     - shadow
     - 32
     - as OFS_GEAR
   * - 0x094
     - SKEW_STEP
     - shadow
     - 0x00000F16
     - as OFS_STEP
   * - 0x098
     - SKEW_GEAR
     - shadow
     - 32
     - as OFS_GEAR
   * - 0x09C
     - PWR_FLOOR
     - shadow
     - 65536
     - [31:0]
   * - 0x0A0
     - QUAL_SHIFT
     - shadow
     - 0x0306
     - [5:0] SENS_SHIFT, [13:8] PWR_SPREAD_SHIFT
   * - 0x0A4
     - MEAN_SPREAD
     - shadow
     - 1024
     - [15:0] 1/16 LSB
   * - 0x0A8
     - OFS_DELTA
     - shadow
     - 3
     - [15:0] 1/16 LSB
   * - 0x0AC
     - TRIM_WIN
     - shadow
     - 1000
     - [15:0]
   * - 0x0B0
     - TRIM_Q
     - shadow
     - 1510
     - [11:0] Q
   * - 0x0B4
     - TRIM_HOLD
     - shadow
     - 4
     - [7:0]
   * - 0x0B8
     - SOLVER_CFG
     - shadow
     - 0x08660A0F
     - [5:0] DET_SHIFT, [13:8] P2_SHIFT, [18:16] MOMENT_LEAK, [23:20]
       GEAR_SLACK, [31:24] WARM_UP
   * - 0x0C0 + 4i
     - counters
     - RO
     - 0
     - [15:0] saturating, i as in the counter table
   * - 0x0E8
     - SNAP_CTRL
     - RW
     - 0
     - [0] SOURCE (0 corrected output, 1 raw input), [2:1] TRIGGER (0
       immediate, 1 index, 2 marker), write: [8] ARM, [9] CANCEL (read 0)
   * - 0x0EC
     - SNAP_STATUS
     - RO
     - 0
     - [0] ARMED, [1] CAPTURING, [2] DONE
   * - 0x0F0, 0x0F4
     - SNAP_N_LO, HI
     - RW
     - 0
     - capture trigger sample index N
   * - 0x0F8, 0x0FC
     - SNAP_FIRST_LO, HI
     - RO
     - 0
     - idx of the first beat of the last capture that fired
   * - 0x100 + 16k
     - OFS k
     - shadow
     - 0
     - [11:0] signed, read sign-extended
   * - 0x104 + 16k
     - GAIN k
     - shadow
     - 0
     - [15:0] signed, read sign-extended
   * - 0x108 + 16k
     - SKEW k
     - shadow
     - 0
     - [19:0] total skew T, signed, read sign-extended
   * - 0x10C + 16k
     - DTC k
     - shadow
     - 0
     - [6:0] signed, read sign-extended
   * - 0x200 + 16k
     - ACT_OFS k
     - RO
     - 0
     - active offset, sign-extended
   * - 0x204 + 16k
     - ACT_GAIN k
     - RO
     - 0
     - active gain, sign-extended
   * - 0x208 + 16k
     - ACT_SKEW k
     - RO
     - 0
     - T = q Q + c, sign-extended
   * - 0x20C + 16k
     - ACT_TRIM k
     - RO
     - 0
     - [15:0] q sign-extended, [31:16] c
   * - 0x400 + 64k + 8j
     - STAT k, j
     - RO
     - 0
     - LO and HI words of SUM (j=0), POWER (1), MSD (2), SENS (3), OOB_B (4),
       OOB_C (5), sign-extended to 64 bits. OOB_B and OOB_C are the solver's
       B_k and C_k
   * - 0x430 + 64k
     - STAT_OVR k
     - RO
     - 0
     - [24:0]
   * - 0x434 + 64k
     - STAT_SAT k
     - RO
     - 0
     - [5:0] saturation flags of SUM, POWER, MSD and SENS of the lane, then
       [4] any B or C, [5] any moment sum, the same on every lane
   * - 0x8000 + 32b + 4p
     - SNAP_DATA b, p
     - RO
     - undefined
     - [15:0] lane 2p, [31:16] lane 2p + 1 of buffer beat b

Shadow registers read back the shadow. A write of WIN_LOG2 outside 12 to 24,
of MARKER_SHIFT below 4, or of L_APPLY while a commit is armed or fired or
within 132 cycles before the landing of an update or restart reload (see DTC
port), is refused with PSLVERR and APB_ERR and changes nothing.

The WIN_LOG2 and MARKER_SHIFT refusals are judged on the field as the byte
strobes leave it, so a write that does not strobe the field's byte is not
refused.

Reading ACT_OFS and ACT_GAIN returns the coefficient in effect for the beat at
the offset and gain stages. Within the four cycles after a landing beat enters
the block, either value may be returned. ACT_SKEW and ACT_TRIM return the
trim's q and c, which may change on any cycle from the firing cycle of a commit
(or the restart cycle) to its first landing cycle. For an update landing on X,
both registers may read old or new from the cycle after the last beat of its
window to X, and read new after X.

Status and counters
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - bit
     - name
     - set by
   * - 0
     - ACC_SAT
     - a completed window with a saturated accumulator
   * - 1
     - INT_LIMIT
     - an integrator saturated or a c clamped
   * - 2
     - TRIM_LIMIT
     - a trim step refused at a code limit
   * - 3 to 9
     - FRZ_OVR, FRZ_SAT, FRZ_POWER, FRZ_SENS, FRZ_MEAN_SPREAD, FRZ_PWR_SPREAD,
       FRZ_OFS_DELTA
     - the freeze reason held on a completed window
   * - 10
     - REALIGN
     - a realignment
   * - 11
     - COMMIT_CANCELLED
     - a commit cancelled by CANCEL or a realignment
   * - 12
     - COMMIT_REFUSED
     - a refused arming
   * - 13
     - COMMIT_LANDED
     - a commit landed on every lane
   * - 14
     - WINDOW_DONE
     - a window completed
   * - 15
     - UPDATE_DROPPED
     - an update dropped by a schedule stop
   * - 16
     - SNAP_READ_ERR
     - a snapshot data read refused while the buffer is busy
   * - 17
     - APB_ERR
     - an access completed with PSLVERR other than a refused commit or restart
   * - 18
     - RESTART_REFUSED
     - a refused CAL_RESTART
   * - 19
     - SNAP_DONE
     - a snapshot capture completed
   * - 20
     - SNAP_CANCELLED
     - a snapshot capture cancelled by a realignment
   * - 21
     - FRZ_GUARD
     - the freeze reason held on a completed window

Writing 1 to a status bit clears it. When a bit is set and cleared on the same
cycle, the set wins. REALIGN, COMMIT_CANCELLED and SNAP_CANCELLED set by a
realignment on cycle r, and UPDATE_DROPPED set by a schedule stop on cycle s,
also win over a clear acting on r + 1 (s + 1). Such a clear comes from
software that cannot have seen the event, because reads show it from r + 2
(s + 2). ``irq`` is high at the edge E_c when STATUS AND IRQ_EN was
nonzero after input cycle c-2, which is the value a read acting on cycle c
would see. It is low at E_0 and E_1.

.. list-table::
   :header-rows: 1

   * - i
     - counter
   * - 0 to 6
     - FRZ_OVR, FRZ_SAT, FRZ_POWER, FRZ_SENS, FRZ_MEAN_SPREAD, FRZ_PWR_SPREAD,
       FRZ_OFS_DELTA
   * - 7
     - UPDATE_DROPPED
   * - 8
     - REALIGN
   * - 9
     - COMMIT_CANCELLED

Snapshot buffer
---------------

The snapshot buffer holds 1024 consecutive beats of 16 x 16 bits, taken from
the corrected output or from the raw input. Software arms a capture, the
capture starts on its trigger, and the beats are read back over APB once it
is complete.

Arming
~~~~~~

A write to SNAP_CTRL with ARM set arms a capture with the SOURCE and TRIGGER
of the same write. Let a be the cycle the write acts on. The capture fires on
cycle s:

.. list-table::
   :header-rows: 1

   * - TRIGGER
     - s
   * - immediate (0)
     - a
   * - index (1)
     - the first cycle c >= a with cyc(c) - floor(N / 16) >= 0, taken as a
       signed 60-bit difference, where N = {SNAP_N_HI, SNAP_N_LO} at arming.
       An index already passed fires on a.
   * - marker (2)
     - the first cycle c >= a whose beat carries TUSER ``marker``

``cyc(c)`` is the comparison number of cycle c as defined under Clock, reset
and cycle numbering. The low four bits of N are ignored, because a capture
takes whole beats.

A realignment on cycle c cancels an index or marker capture that has not
fired on an earlier cycle. The capture then never fires, SNAP_CANCELLED is
set in STATUS on cycle c (seen by a read acting on c + 2), and the buffer is
idle from cycle c + 1. An immediate capture
is never cancelled. A write of SNAP_CTRL with CANCEL acting on cycle k drops
an armed capture that has not fired on an earlier cycle in the same way, but
without setting SNAP_CANCELLED, also when a realignment falls on cycle k.
CANCEL after firing does nothing.

Capture
~~~~~~~

A capture that fires on cycle s takes the beats of input cycles s to
s + 1023, in order, into buffer beats 0 to 1023. With SOURCE = 0 a beat is the
sixteen 16-bit output samples of that input cycle as sent on TDATA. With
SOURCE = 1 it is the sixteen input codes of that cycle, sign-extended to 16
bits. SNAP_FIRST is loaded with idx(s), the sample index of lane 0 of the
first beat, after any realignment on cycle s itself. A capture that has fired
always completes, whatever the counter, the commits and the loops do.

The capture is complete on cycle D = s + 1025 + L_s, where L_s is 0 for the
raw input and the variant's latency (16 or 6) for the corrected output. On
cycle D - 1 SNAP_DONE is set in STATUS.

The buffer is *busy* for cycle t when a capture armed on cycle a has
a < t, and t < D if it has fired, or t <= k if it was cancelled on cycle k.
SNAP_STATUS read by an access acting on cycle t shows the buffer for cycle
t - 1:

* ARMED when busy for t - 1 and the capture has not fired by cycle t - 2
* CAPTURING when busy for t - 1 and the capture fired on cycle t - 2 or earlier
* DONE when a capture has completed (t - 1 >= D) since reset and no capture
  has been armed since

Readback
~~~~~~~~

Beat b, lanes 2p and 2p + 1 (p = 0 to 7), is read at
0x8000 + 32 b + 4 p, lane 2p in bits [15:0] and lane 2p + 1 in bits [31:16].
Every word of 0x8000 to 0xFFFF is mapped.

Let E_s be the edge at which a SNAP_DATA read starts (see APB timing). If the
buffer is busy for cycle s, the read completes at E_{s+1} with PSLVERR and no
wait state, returns zero, and sets SNAP_READ_ERR (not APB_ERR). Otherwise it
completes at E_{s+3}, exactly two wait states, with the word. Writes to
SNAP_DATA complete with PSLVERR and APB_ERR and no wait state.

The data of a word reads as captured by the last capture that completed. After
a hardware reset, and until a capture completes, the contents are undefined.
A capture that was cancelled leaves the buffer contents as they were.

Registers
~~~~~~~~~

A write of SNAP_CTRL acting on cycle t while the buffer is busy for cycle
t - 1, other than one with CANCEL alone, is refused with PSLVERR and APB_ERR
and changes nothing. So is a write with both ARM and CANCEL, or with ARM and
TRIGGER = 3. SNAP_N_LO and HI can
be written at any time and are taken at arming. A write of SNAP_CTRL with
neither ARM nor CANCEL only stores SOURCE and TRIGGER. A write with CANCEL
leaves SOURCE and TRIGGER unchanged.

Byte strobes apply as to any register, so ARM and CANCEL count only when byte
1 is strobed. An arming write stores and uses SOURCE and TRIGGER as they stand
after the write, which keeps their old values when byte 0 is not strobed.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - a shadow write acting on the firing cycle F or earlier
     - part of the commit
   * - a shadow write acting on F + 1 or later
     - belongs to the next commit, its dirty bit stays set
   * - arming while a commit is armed or fired
     - refused
   * - a realignment on cycle t-4 to t-2 and an ARM or NOW acting on t
     - refused
   * - a realignment on cycle t-1 and an ARM or NOW acting on t
     - no PSLVERR, the commit is cancelled as it arms
   * - a realignment on the firing cycle or earlier
     - cancels the commit, which does not fire
   * - a realignment after firing
     - the commit completes on its sample index as computed at arming
   * - a realignment on the stop cycle of an armed commit
     - the schedule stops, the commit is cancelled, and the schedule restarts
       1024 cycles later
   * - a CANCEL acting on the stop cycle of an armed commit
     - the schedule does not stop
   * - a commit's schedule stop while a calibration restart is pending
     - the pending restart is cancelled, its reload update is dropped
       (UPDATE_DROPPED) unless it is due within L_apply + 3 cycles, and the
       schedule restarts after the commit lands
   * - a commit and an update on the same beat
     - cannot happen because of the schedule stop. If it did, the commit would
       win and the update would be dropped and counted
   * - CAL_RESTART while a commit is armed or fired
     - refused
   * - CAL_RESTART while a restart is pending
     - the later one restarts the schedule again, the earlier reload is
       dropped if not yet decided
   * - a status bit set and cleared on one cycle, or REALIGN,
       COMMIT_CANCELLED, SNAP_CANCELLED or UPDATE_DROPPED cleared on the cycle
       after the event that set it
     - set wins
   * - software and hardware reading a statistic as a window completes
     - either window, see Statistics
   * - a write to L_APPLY while a commit is armed or fired
     - refused
   * - a write to L_APPLY acting on cycle t while an update or a restart
       reload is due to land on a cycle X with t <= X <= t + 132, as defined
       under DTC port
     - refused, so that every DTC strobe stays L_apply ahead of its landing
   * - a snapshot data read while the buffer is busy
     - PSLVERR with no wait state, SNAP_READ_ERR
   * - arming a capture while the buffer is busy
     - refused
   * - a realignment on the cycle an index or marker capture would fire
     - the capture is cancelled
   * - a realignment, commit or reset of the loops during a capture that has
       fired
     - the capture completes on its beats

Reset
-----

A hardware reset returns every register, coefficient, integrator, statistic and
counter to its reset value, cancels any commit and any snapshot capture, and
stops the schedule. The snapshot contents are undefined after it. The
schedule then starts at X_0 = 1024, and every DTC is strobed with code 0 at
E_1.
