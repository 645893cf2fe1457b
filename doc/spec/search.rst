N-segment code search
=====================

The code search finds the code phase of a channel once frequency acquisition has
locked its carrier. It correlates the channel's prompt 4-bit chip samples with a
256-chip piece of the local code, split into N segments of M = 256/N chips, and
sums the squared magnitudes of the segment correlations. Data transitions inside
the 256 chips then only cost the segments they fall in, which is what keeps the
search working at a spreading factor of 12. The method is the one in "Design of
acquisition algorithm for spread spectrum signal based on truncated PN code
segmentation", section 1.2 for the N-segment aggregate and section
1.3 for the time-shared correlator.

One unit (``gb_code_search``) serves both channels. It runs one channel's whole
search at a time and holds all of that search's state, so nothing of a search
survives into the next job.

Ports
-----

Per-channel vectors carry channel c in bits ``[c*W +: W]``.

======================= === ========= ===============================================
port                    dir width     meaning
======================= === ========= ===============================================
``reg_srch_nlog2``      in  3 per ch  log2 N, 0 to 6 (7 is taken as 6)
``reg_srch_klog2``      in  2 per ch  log2 K, the fractional steps per chip
``reg_srch_dwells``     in  4 per ch  verification dwells V
``reg_srch_accept``     in  4 per ch  crossings needed to accept, out of V
``reg_srch_passes``     in  8 per ch  passes before the search gives up
``reg_srch_theta``      in  16 per ch threshold theta in units of 1/65,536
``reg_srch_code_start`` in  10 per ch first local code chip s, 0 to 1,022
``seq_srch_req``        in  1 per ch  level, the sequencer wants a search
``seq_abort``           in  1 per ch  level, abort and clear the channel's job
``trk_chip_valid``      in  1 per ch  one pulse per prompt chip sample
``trk_chip_i``, ``_q``  in  4 per ch  two's complement code v, level 2v+1
``trk_chip_index``      in  10 per ch local code chip index of the sample's chip
``trk_code_valid``      in  1 per ch  local code bit strobe after a code request
``trk_code_bit``        in  1 per ch  code bit, 0 is +1 and 1 is -1
``srch_grant``          out 1 per ch  high while the channel's job runs
``srch_code_req``       out 1 per ch  one-cycle request for 256 code bits
``srch_code_start``     out 10        first chip of the request (latched s)
``srch_slew_valid``     out 1 per ch  one-cycle request to slew the code NCO
``srch_slew_frac``      out 8         slew size in 1/256 chip, 256/K
``srch_done``           out 1 per ch  one-cycle end of job
``srch_found``          out 1         with ``srch_done``, a code phase was accepted
``srch_target_chip``    out 10        with ``srch_done``, target code chip
``srch_target_frac``    out 8         with ``srch_done``, target fraction (always 0)
``srch_peak_metric``    out 32        R_N of the last candidate, zero-extended
``srch_obs_valid``      out 1         one hypothesis result
``srch_obs_index``      out 10        ``trk_chip_index`` of the hypothesis' last chip
``srch_obs_rn``         out 32        R_N, zero-extended
``srch_obs_amag``       out 16        A, zero-extended
``srch_obs_hit``        out 1         threshold result
``srch_abort_ack``      out 1 per ch  abort acknowledge, four-phase
======================= === ========= ===============================================

``srch_code_start``, ``srch_slew_frac``, ``srch_found``, ``srch_target_*``,
``srch_peak_metric`` and the ``srch_obs_*`` outputs belong to the channel being
served. ``srch_target_*`` and ``srch_found`` are only meaningful with
``srch_done``.

Arithmetic
----------

Chip samples and code
~~~~~~~~~~~~~~~~~~~~~

A chip sample is y = y_I + j·y_Q with y_I = 2·v_I + 1 and y_Q = 2·v_Q + 1, where
v is the 4-bit two's complement code on ``trk_chip_i`` and ``trk_chip_q``. So
both parts are odd integers from -15 to +15. Within a pass we number the
channel's chips in arrival order and write y_t for the sample of chip t.

At the start of a job the unit loads the 256 code chips c_0 to c_255, where c_k
is local code chip (s + k) mod 1,023 and s is the latched code start. A code
bit of 0 is c = +1 and a bit of 1 is c = -1.

Hypothesis
~~~~~~~~~~

The hypothesis that ends at chip t lines up chips t-255 to t with c_0 to c_255,
so chip t-255+k is multiplied by c_k. In other words it claims that while the
local code NCO held chip ``trk_chip_index(t)``, the received signal carried
code chip (s + 255) mod 1,023.

Segment sums
~~~~~~~~~~~~

With M = 256/N, for j = 1 to N

  T_j(t) = sum over i = 0 to M-1 of y_(t-M+1+i) · c_((j-1)M+i)

computed separately for the I and the Q part. Because M is even and every level
is odd, both parts of T_j are even, so

  q_j(t) = \|T_j(t)\|² / 4 = (Re T_j / 2)² + (Im T_j / 2)²

is an exact integer.

Chain and aggregate
~~~~~~~~~~~~~~~~~~~

  Z_0(t) = 0,   Z_j(t) = Z_(j-1)(t-M) + q_j(t),   R_N(t) = Z_N(t)

This unrolls to the direct N-segment sum

  R_N(t) = sum over j = 1 to N of q_j(t - (N-j)·M)

and segment j of that sum correlates chips t-256+(j-1)M+1 to t-256+jM with
c_((j-1)M) to c_(jM-1). The time-shared datapath gives the direct sum bit for
bit, so a model can compute R_N(t) straight from the 256 samples.

Magnitude and normalizer
~~~~~~~~~~~~~~~~~~~~~~~~

\|y\| is read from a table of round(2·sqrt(y_I² + y_Q²)), which is the magnitude
in units of half a level. The table depends only on \|y_I\| and \|y_Q\|:

======== === === === === === === === ===
\|y_I\|   1   3   5   7   9   11  13  15
======== === === === === === === === ===
**1**     3   6   10  14  18  22  26  30
**3**     6   8   12  15  19  23  27  31
**5**     10  12  14  17  21  24  28  32
**7**     14  15  17  20  23  26  30  33
**9**     18  19  21  23  25  28  32  35
**11**    22  23  24  26  28  31  34  37
**13**    26  27  28  30  32  34  37  40
**15**    30  31  32  33  35  37  40  42
======== === === === === === === === ===

The columns are \|y_Q\|. No entry is a tie, because 2·sqrt(n) is never an odd
multiple of one half for integer n.

  A(t) = sum over k = 0 to 255 of \|y_(t-k)\|

covers the same 256 chips as R_N(t).

Threshold
~~~~~~~~~

The normalized correlation is R^ = 16·R_N·L / (M·A²), with L = 256. It is 1.0
for a noise-free aligned signal without transitions, as in the paper, and about
N/256·4/π for noise alone. The threshold test R^ >= theta, with
theta = ``reg_srch_theta``/65,536 and n = log2 N, is done exactly as

  hit(t)  =  R_N(t) · 2^(20+n)  >=  reg_srch_theta · A(t)²

The reset value of ``reg_srch_theta`` is 19,661 (0.3).

When two hypotheses a and b are compared, b is larger when
R_N(b)·A(a)² > R_N(a)·A(b)², so a tie keeps a.

Threshold against N
~~~~~~~~~~~~~~~~~~~

Noise alone gives an R^ that grows in proportion to N, so theta has to grow
with N as well. The reset theta of 0.3 suits N = 32. At N = 64 it lies below
the mean noise-alone R^ of about 0.316, so more than half of the noise cells
cross it and verification is left to reject them. Software should therefore set
``reg_srch_theta`` with N from the table below, which keeps the false alarm
rate at or below 2.5·10⁻⁵ per tested cell.

We measured the table on the search model with ``make srch-theta``. The chip
samples are Gaussian noise through the AGC quantizer, and each N is scanned
over 4,000,000 consecutive hypotheses at two quantizer steps. One is the step
at which the AGC settles (a mean level magnitude of 5), the other the coarser
step at the low edge of its dead band (a mean magnitude of 4.375), which gives
a slightly higher tail. The tail columns give the R^ that a fraction
2.5·10⁻⁵ of the cells reach. Theta is the higher tail plus at least 0.005,
rounded up to the next 0.01, and the last column counts the cells at the
coarse step that still reach it.

=== ======= ============= ============= ===== ================== ============
N   mean R^ tail, settled tail, coarse  theta ``reg_srch_theta`` cells at or
                                                                 above theta
=== ======= ============= ============= ===== ================== ============
1   0.0049  0.052         0.052         0.06  3,933              16
2   0.0099  0.064         0.064         0.07  4,588              36
4   0.0198  0.085         0.086         0.10  6,554              8
8   0.0395  0.119         0.121         0.13  8,520              26
16  0.0790  0.178         0.180         0.19  12,452             24
32  0.1581  0.282         0.287         0.30  19,661             20
64  0.3161  0.470         0.475         0.49  32,113             21
=== ======= ============= ============= ===== ================== ============

The mean matches N/256·4/π to within 1 %. Consecutive hypotheses share 255
of their chips, so the cells are not independent, and repeated runs with
other noise moved the tail at N = 64 by up to 0.01. The margin and the
coarse step cover that.

Widths and worst cases
~~~~~~~~~~~~~~~~~~~~~~

Every level has magnitude 15 at most, so the worst cases are these.

====================== ====================== ======
quantity               largest value          bits
====================== ====================== ======
Re T_j, Im T_j         ±15·M, ±3,840 at N = 1 13 signed
q_j                    112.5·M², 7,372,800    23
chain entry Z_j, j<N   1,843,200 (N = 2)      21
R_N                    28,800·M, 7,372,800    23
A                      256·42 = 10,752        14
A²                     115,605,504            27
R_N·2^(20+n)           7,730,941,132,800      43
theta·A²               7,576,201,658,368      43
====================== ====================== ======

Search procedure
----------------

Job start and settings
~~~~~~~~~~~~~~~~~~~~~~

A job starts when the unit grants a channel. In that cycle it latches the
channel's N, K, theta, V, accept count, pass count and code start, and it uses
only the latched copies until the job ends, so a register commit during a
search takes effect at the next job. In the first cycle of the job it pulses
``srch_code_req`` with ``srch_code_start`` = s, and it takes the next 256
``trk_code_valid`` strobes as c_0 to c_255 in order.

Passes
~~~~~~

A pass starts with the first chip sample after the code has been loaded, or
after the slew that ended the previous pass. That sample is chip 0 of the pass.
Chip 0 is not used by any hypothesis, because its integration may straddle the
slew. The hypotheses of a pass end at chips 256, 257 and onwards, and the first
1,023 of them (chips 256 to 1,278) are the scan, which covers every integer
code phase once at the pass's fractional phase. So a pass without a crossing
takes 1,279 chips.

Candidate and peak
~~~~~~~~~~~~~~~~~~

The scan does not stop at the first crossing. The first scan hypothesis with a
hit becomes the candidate, and every later scan hypothesis t with hit(t)
replaces it if its R^ is larger, so a tie keeps the earlier one. The candidate
b is settled at the last scan hypothesis (chip 1,278), and
``srch_peak_metric`` takes its R_N.

We verify the largest crossing rather than the first because a strong signal
also crosses theta at sidelobes of the 256-chip code piece. Without noise they
reach R^ 0.23 to 0.34 at N = 32, and they come back on every code period, so
verification cannot reject them. At 3 dB chip SNR, for example, one scan held
ten sidelobes between 0.30 and 0.34 and the true phase at 0.82. Near the
detection limit a noise cell crosses theta in only about one scan in 40 (1,023
cells at 2.5e-5), so the choice costs no detection probability. It costs time
instead, because a pass with a crossing always runs the whole scan before its
first dwell.

Verification
~~~~~~~~~~~~

The candidate b is tested again at hypotheses b + 1,023·d for d = 1 to V,
which see the same code phase on fresh samples. Each of them that hits counts
as a crossing. The pass succeeds as soon as the crossings reach the accept
count, and fails as soon as the crossings plus the dwells still to come are
below it. The outcome is checked first at chip 1,278, before any dwell. A scan
without a crossing has no candidate, and its pass fails there whatever the
accept count, 0 included. With a candidate, an accept count of 0 succeeds there
and an accept count above V fails there. The reset values give V = 3 and an
accept count of 2.

End of a pass and of the job
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The pass ends at hypothesis h_d, which is the one that settled the outcome, or
chip 1,278 when the scan finds no crossing. Hypotheses after h_d belong to no
pass. The next action happens in the cycle of the chip sample strobe for chip
h_d + 2:

* If the pass succeeded, ``srch_done`` is asserted with ``srch_found`` = 1.
* If the pass failed and it was the last of ``reg_srch_passes`` passes,
  ``srch_done`` is asserted with ``srch_found`` = 0 and the target is 0.
* Otherwise ``srch_slew_valid`` is asserted with ``srch_slew_frac`` = 256/K,
  and the next pass begins. With K = 1 there is no slew pulse, because a whole
  chip step adds nothing the scan does not already cover.

Chips h_d + 1 and h_d + 2 belong to no pass, and chip h_d + 3 is chip 0 of
the next pass. This holds for K = 1 as well, where no slew is pulsed.

A pass count of 0 ends the job with ``srch_found`` = 0 at the first chip sample
after the code load, in that sample's strobe cycle. ``srch_grant`` falls in the cycle after ``srch_done``.

Handoff target
~~~~~~~~~~~~~~

Let b be the accepted candidate and e = (h_d - b) mod 1,023, which is 0 after
a verification dwell and 1,278 - b when the accept count is 0. A pass is only
accepted with a candidate, so e is always defined. Chip h_d carries
received code chip (s + 255 + e) mod 1,023, and ``srch_done`` is asserted in
the strobe cycle of chip h_d + 2, so the received code chip that starts at the
end of that chip is

  ``srch_target_chip`` = (s + 258 + e) mod 1,023,   ``srch_target_frac`` = 0

The target is the phase of the chip boundary at which chip h_d + 2 was dumped.
The fractional phase found by the passes is already in the NCO, because the
search slewed it there, so the handoff only moves the NCO by whole chips. The
sequencer should therefore slew by ``srch_target_chip`` minus the chip index of
the NCO and leave the fraction alone, because the NCO has run on past that
boundary by the delay of the chip sample path when it sees ``srch_done``.

Observation port
~~~~~~~~~~~~~~~~

``srch_obs_valid`` pulses once for every hypothesis of every pass, from chip 256
up to and including h_d, in order, with ``srch_obs_index`` =
``trk_chip_index(t)``, R_N(t), A(t) and hit(t). It comes 26 to 32 cycles after
the strobe of chip t, depending on N, and always before the strobe of chip
t+2.

Datapath and schedule
---------------------

Chip samples of the served channel must be at least 26 cycles apart, as the
code NCO makes them at 81.92 MHz and 3.069 Mcps, except that the first sample
after a slew may come early. The tracking channel gives this in CODE_SEARCH,
where the only slews that move its NCO are the search's own (front-end
specification, "Chip spacing"). The slew reaches the NCO one cycle after the
strobe of chip h_d + 2 and ends chip h_d + 3, chip 0 of the next pass, 1/K
chip early (13 or 14 cycles after chip h_d + 2 at K = 2). Chip 0 starts no
run, so every chip that starts a run comes 26 cycles or more after the one
before, and the bound checker flags one that does not. Every chip sample
shifts into a 256-entry sample register and updates A by adding the new
magnitude and dropping the oldest.
Each chip from chip 1 of a pass onwards then gets one correlation run.

Correlator
~~~~~~~~~~

The correlator has 16 taps. In each cycle of a run every tap takes one sample
from the sample register and one code sign, forms the I and Q products by
conditional negation, and an adder tree sums them in groups of 4, 8 and 16.
The run walks through the 256 code products in order, so segment 1 comes first.
For M >= 16 a segment takes M/16 cycles and its sum is accumulated. For
M = 8 each cycle finishes two segments. For M = 4 only 12 taps are used and each
cycle finishes three segments, because the chain memory can retire three
entries per cycle. The code is held in a 256-bit register that rotates by the
taps used in each cycle, so it is back in place at the end of every run. A code
sign is the previous segment's sign at the same offset flipped by
c_((j-1)M+i) xor c_((j-2)M+i), as in the paper's equation (17). Holding the code
bits themselves gives the same signs without storing the flips.

A run starts in cycle 3 after the strobe of its chip, and its last tap cycle is
cycle 18, or 24 at N = 64, so the window holds still for the whole run. The
products of a tap cycle go into the adder tree in the same cycle, and the
squares of a segment into the sum of \|T\|²/4, so the first row read comes in
cycle 5 and the last segment of a run in cycle 21, or 27 at N = 64.

Two squarers per finished segment form (Re T/2)² and (Im T/2)², so a cycle
needs six at most.

========= ========= ================= ===================== =====================
N         M         cycles per run    segments per cycle    chain words per row
========= ========= ================= ===================== =====================
1         256       16                1/16                  none
2         128       16                1/8                   1 (shared by 6 rows)
4         64        16                1/4                   1 (shared by 2 rows)
8         32        16                1/2                   2
16        16        16                1                     3
32        8         16                2                     6
64        4         22                3                     11
========= ========= ================= ===================== =====================

Chain memory
~~~~~~~~~~~~

The N-1 FIFOs of M entries are one single-port RAM of 64 words by 126 bits,
which is six 21-bit entries per word, three in each 64-bit half. At 8,064
bits it is over the macro threshold, so the RAM wrapper builds it from two
64-bit-wide single-port SG13G2 macros with bit masks. Flops would need 5,355
bits plus four read and write ports, several times the area. Chip t uses row r = t mod M, counted from chip 1 of the pass. For
N >= 8 row r starts at word r·W with W words per row from the table, and entry
Z_j sits in word r·W + (j-1) div 6 at lane (j-1) mod 6. For N = 2 the single
entry of row r is word r div 6, lane r mod 6. For N = 4 the three entries of
row r are word r div 2, lanes 3·(r mod 2) to 3·(r mod 2) + 2. Lane x of a word
is bits [21x +: 21].

Each word of a row is read and then written back under a bit mask. Segments
arrive in ascending j, and Z_j(t) = Z_(j-1)(t-M) + q_j(t) takes the old
Z_(j-1) from the same word, or from the last lane of the previous word, which
is kept when that word is finished. So every entry is read before it is
overwritten. Reading the next word and writing the last one take one cycle
each, so six entries retire every two cycles. At N = 64 the last write of a run
falls on cycle 27 after the strobe and the next row's first read on cycle 31 or
later.

Normalizer
~~~~~~~~~~

One multiplier of 27 by 8 bits with a 51-bit accumulator serves the threshold
and the comparison. It works in ten steps per chip, each of which multiplies a
27-bit operand by 8 bits of the other one and adds or subtracts the product at
its place in the accumulator.

========== ================= ============================================
cycle      steps             result
========== ================= ============================================
6 to 7     A(t)·A(t)         A(t)², held for the decision
8 to 9     A(t)²·theta       theta·A(t)², held for the hit
10 to 12   A(t)²·R_N(ref)    accumulator = -R_N(ref)·A(t)²
R to R+2   A(ref)²·R_N(t)    accumulator = R_N(t)·A(ref)² - R_N(ref)·A(t)²
========== ================= ============================================

Cycles count from the strobe of chip t. R is the cycle in which R_N(t) is ready,
22 for N up to 32 and 28 for N = 64, and ref is the hypothesis being compared
against. In cycle R+3 the unit takes the hit and the comparison, where t is the
larger when the accumulator is above zero, and the observation follows in cycle
R+4. theta·A² is kept as its bits from 2^20 upwards plus one bit that is set
when any lower bit is, which gives the exact threshold test because R_N·2^(20+n)
has no bits below 2^20.

The decision reads R_N(t), A(t), A(t)² and the hypothesis' chip numbers from
the registers that the next chip overwrites, and the steps of cycles 10 to 12
read the reference, which only a decision changes. At 26 cycles between chips
the next chip's first step comes in cycle 32, after the decision of chip t at
N = 64, so these registers need no pipeline copies.

Multipliers
~~~~~~~~~~~

================== ======= ===============================================
kind               count   use
================== ======= ===============================================
sign               32      16 taps, I and Q
squaring           6       up to three segments per cycle, I and Q
normalization      1       27 by 8 bits, A², theta·A² and the comparison
total              39      the same at every N, so 39 at N = 32
================== ======= ===============================================

Arbitration and abort
---------------------

The unit serves requests round-robin, channel 0 first after reset. A job for
channel c runs from its grant to its ``srch_done``. A request must fall by the
cycle after ``srch_done``. A request still high two cycles after
``srch_done`` starts a new job.

``seq_abort`` for the served channel stops the job in the same cycle. The RAM
is not accessed again for it, no ``srch_done``, slew or observation follows,
and the job's state is cleared. ``srch_abort_ack`` rises in the next cycle and
stays high until ``seq_abort`` falls. An abort for a channel that is not being
served is acknowledged the same way. A channel is never granted while its abort
is high.
