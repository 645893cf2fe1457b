Weak-signal search
==================

The weak-signal search (``gb_weak_search``, large build only) acquires code
phase and Doppler together when the chip SNR is too low for frequency
acquisition. A partial matched filter bank correlates the channel's chip
samples with the local code at 32 code phases, half a chip apart. Each data
bit is cut into P partial sums per phase, and a zero-padded 128-point
transform of those sums turns the residual carrier into a frequency bin. The
squared bins of many bits are added up non-coherently in a 4,096-cell
accumulator, with every cell moved along the code axis by the code drift that
its bin implies. The method follows "Implementation of Rapid PN Code
Acquisition Based on Partial Matched Filter Bank and FFT",
section 2 for the PMF-FFT structure, section 3.5 for the Doppler compensation
of the accumulator addresses and section 3.6 for a threshold from the
measured mean and spread.

One unit serves both channels, one channel's whole search at a time. It
borrows the shared FFT engine for the transforms, one bit at a time, and
owns the accumulator SRAM (``gb_ram_sp``, 4,096 x 16).

Sequencer interface
-------------------

* ``seq_weak_req[c]`` is high while channel c is in WEAK_SEARCH and not
  aborting.
* The search starts a new search from ``BLOCK_START`` at the centre sub-band
  when it sees the request rise.
* It may pulse ``weak_dop_set_valid[c]`` with ``weak_dop_set_word`` at a dwell
  start while the request is high. The Doppler word owner in WEAK_SEARCH is
  the weak search (``GB_DOP_OWN_WEAK``), and the sequencer has already set the
  word to ``CH_DOP_CENTRE`` on entry.
* It ends with a one-cycle ``weak_done[c]`` with ``weak_found`` and, when
  found, ``weak_target_chip``, ``weak_target_frac`` and ``weak_dop_word``
  valid in that cycle.
* The sequencer then goes to PULL_IN (found) or HOLDOFF (not found, with
  SEARCH_FAIL status and interrupt).

The sequencer enters WEAK_SEARCH only while the active SF is at least 2,046
and sets the early grid half a chip ahead of prompt there.

Settings
--------

The three configuration words are shadowed. ``reg_weak_cfg`` carries
``CH_WEAK0`` in bits [31:0], ``CH_WEAK1`` in [63:32] and ``CH_WEAK2`` in
[95:64] of each channel's 96 bits.

.. list-table::
   :header-rows: 1

   * - register
     - bits
     - field
     - reset
     - use
   * - ``CH_WEAK0``
     - 7:0
     - ``PARTS``
     - 128
     - P, partial sums per bit, 1 to 128. 0 and values above 128 count as 128
   * - ``CH_WEAK0``
     - 15:8
     - ``BITS``
     - 32
     - Q, stored bits per dwell, 0 counts as 256
   * - ``CH_WEAK0``
     - 31:16
     - ``ALPHA``
     - 0x0500
     - alpha in units of 1/256 (reset 5.0)
   * - ``CH_WEAK1``
     - 5:0
     - ``BLOCKS``
     - 0
     - hypothesis blocks searched per sub-band, 0 counts as 64
   * - ``CH_WEAK1``
     - 13:8
     - ``BLOCK_START``
     - 0
     - first block of every sub-band
   * - ``CH_WEAK1``
     - 21:16
     - ``SUBBANDS``
     - 4
     - S, sub-bands on each side of the centre, so 2S + 1 in all
   * - ``CH_WEAK1``
     - 27:24
     - ``VERIFY``
     - 1
     - V, verification dwells after a detection
   * - ``CH_WEAK2``
     - 31:0
     - ``STEP``
     - 10,066,330
     - sub-band step, a Doppler word, also 128 bins

``STEP`` must equal the span of one transform, ``P * CODE_FCW / SF`` rounded,
because the handoff takes one bin as ``STEP/128``. The reset value is that
span for P = 128, SF = 2,046 and the reset ``CODE_FCW``: 192 kHz, so bins of
1.5 kHz. With S = 4, the nine sub-bands cover the centre plus and minus
864 kHz.

Latching
~~~~~~~~

A search is a sequence of visits, and a visit is one hypothesis block at one
sub-band. At the request rise the search latches ``BLOCKS``, ``BLOCK_START``,
``SUBBANDS`` and ``reg_dop_centre``. At the start of each visit it latches SF
(``reg_sf``), P, Q, alpha, V, ``STEP`` and ``AID_RATIO``, and keeps them for
every dwell of the visit, the verification dwells included. A commit during
WEAK_SEARCH therefore applies from the next visit, and the dwells of one
visit never mix bin widths.

A visit whose latched SF is below 2,046 ends the search as not found (see
Handoff), which sends the channel through HOLDOFF back to FREQ_ACQ.

Search order
------------

Blocks are the inner loop and sub-bands the outer one. With ``NB`` blocks
(``BLOCKS``, 0 counting as 64), visit ``v = i*NB + r`` uses

* block ``j = (BLOCK_START + r) mod 64``,
* sub-band ``sigma_i``, taken in the order 0, +1, -1, +2, -2, ... , +S, -S, so
  ``sigma_i = (i + 1)/2`` for odd i and ``-(i/2)`` for even i,

for ``i = 0 .. 2S`` and ``r = 0 .. NB-1``. The sub-band's Doppler word is
``W = (centre + sigma*STEP) mod 2^32``. The search fails after the last
visit, ``NB * (2S + 1)`` in all. A visit that is verified ends the search.

Visit start and pairs
~~~~~~~~~~~~~~~~~~~~~

A visit begins in cycle ``T0`` with a pulse of ``weak_dop_set_valid[c]`` and
``weak_dop_set_word = W``, also for the centre sub-band, and a local code
request. The unit then counts the channel's prompt strobes
(``agc_prompt_valid[c]``) in cycles after ``T0``. The 16th of them is pair 0 of
the visit, which leaves the Doppler word and the code rate aiding time to
settle and the local code time to load.

The first visit of a search begins 4,121 cycles after ``seq_weak_req[c]``
rises. The unit takes 3 cycles to take up the request, runs the clear pass of
the accumulator (4,096 cycles) and then needs 22 cycles to latch the visit's
settings and form its Doppler word and aiding product on the serial
multiplier. The sequencer raises the request 16 cycles after the abort
handshake that enters WEAK_SEARCH (tracking specification, "Weak search and
handoff"), and the handshake takes 4 cycles when every shared unit
acknowledges in the cycle after the abort rises, as on entry from FREQ_ACQ.
So ``T0`` of the first visit is 4,141 cycles after the first cycle in which
``CH_STATUS`` shows WEAK_SEARCH, or 4,137 cycles on entry from HOLDOFF, which
runs no handshake. It comes later when the Viterbi decoder holds its
acknowledgement to finish a step or traceback of the channel (on entry from
PULL_IN or TRACK), and when the unit is still serving the other channel,
whose search it finishes first.

Pair u is formed in the cycle of the prompt strobe of pair u. It holds the
prompt chip sample ``yP(u)`` of that strobe and the early chip sample
``yE(u)`` of the last early strobe (``agc_early_valid[c]``) in or before that
cycle. A chip sample is ``y = (2*vI + 1) + j*(2*vQ + 1)`` with v the 4-bit
two's complement code, as in the N-segment search. With the early grid half a
chip ahead, ``yE(u)`` integrates the half chip before the prompt window of
pair u and the first half of it.

Local code
~~~~~~~~~~

The code of block j is ``c(k) = code chip (16j + k) mod 1,023``, k = 0, 1, 2,
..., with a code bit of 0 as +1 and 1 as -1. It runs on without a break for
the whole visit, across bits and dwells. The unit asks the channel's search
code generator for it in pieces (``weak_code_req[c]`` with
``weak_code_start``): at ``T0`` for 32 chips from ``16j``, and at the strobe
of every pair ``u = 16m`` for 16 chips from ``(16j + 16m + 32) mod 1,023``. It
keeps the first 32 or 16 bits of each load and ignores the rest. A load takes
at most 272 cycles, well inside 16 chips.

Hypotheses
~~~~~~~~~~

Hypothesis h (0 to 31) has grid ``g = h mod 2`` (0 prompt, 1 early) and code
offset ``e = h div 2`` (0 to 15). Its product for pair u is

::

   x_h(u) = y_g(u) * c(u + e)

Hypothesis h claims that the received code phase at the beginning of the
prompt window of pair u is ``16j + u + h/2`` chips. An early hypothesis lines
the early window up with chip ``16j + u + e``, half a chip before the prompt
window begins. The 32 hypotheses therefore sit
at ``16j`` to ``16j + 15.5`` chips, half a chip apart, and the blocks tile the
code period (block 63 overlaps block 0 by one chip).

Bits and partial sums
---------------------

Bit m of the visit is pairs ``m*SF`` to ``m*SF + SF - 1``. A fractional
counter splits it into P partial sums without a divider. For the pair with
index ``i = u - m*SF`` in its bit, the partial sum index is
``p(i) = floor(i*P / SF)``, computed as follows. At the first pair of a bit
the counter ``f`` is 0 and ``p`` is 0. Each pair goes to partial sum ``p``,
and then ``f = f + P``. If now ``f >= SF``, then ``f = f - SF`` and ``p``
grows by one for the next pair. Because P is at most SF, one subtraction is
always enough. Partial sum p holds ``floor(SF/P)`` or ``ceil(SF/P)`` pairs.

Each hypothesis keeps one complex partial sum, 15 bits per part. Every pair
adds its product with saturation, part by part:

::

   S_h <- clamp(S_h + x_h(u)),   clamp to -16,383 .. 16,383

``S_h`` starts from 0 at each partial sum, so partial sum p of hypothesis h
of bit m is ``S_h[m][p]``, the clamped running sum over its pairs in order.

FFT memory
----------

A stored bit takes one half of the FFT memory, selected by point address
bit 13: bit m goes to half ``m mod 2``. Hypothesis h of bit m is the
128-point block with ``base = {m mod 2, 1'b0, h[4:0], 7'b0}``, and partial sum
p is written with ``wr_addr = base + p``, real part ``Re S_h[m][p]``,
imaginary part ``Im S_h[m][p]`` and ``log2n = 7``. Points P to 127 of every
block are written with zero, because the transform works in place and the
previous use of the half left data there. All 32 x 128 points of a stored
bit are written before its transforms start.

Transforms
~~~~~~~~~~

The 32 transforms of a stored bit run in the order h = 0 to 31, each with
``log2n = 7``, ``weak_base = base``, ``scale_fixed = 1`` and
``sched = 14'h007F``. Every stage scales, ``fft_exponent`` is always 7, and
bin ``b`` of hypothesis h is

::

   X_h[m][b] ~ (1/128) * sum over p = 0 .. P-1 of S_h[m][p] * exp(-j*2*pi*b*p/128)

with the exact rounding of the FFT engine's transform arithmetic. With the
inputs clamped to 16,383 and every stage scaled, no output saturates. Bin b
stands for the signed bin ``k = b`` for b < 64 and ``k = b - 128`` otherwise,
a residual carrier of ``k * STEP/128`` in Doppler word units. A positive k
means the Doppler word must grow.

The noise in the bins grows with the square root of SF and not with P,
because the transform of the whole bit sums SF noisy products. At SF 2,046
and a mean chip magnitude of 8, a noise bin has about 3 LSB rms per part,
well above the rounding noise of the seven scaled stages.

Accumulation
------------

Power
~~~~~

Each bin's power is scaled by a shift that grows with SF, so that long bits
do not fill the accumulator:

::

   PSH = max(0, msb(SF) - 10)        msb(SF) is the index of the top set bit
   pw  = min(65,535, (Re X^2 + Im X^2) >> PSH)

So PSH is 0 for SF 2,046, 1 up to 4,095 and 4 from 16,384 to 30,690.

Drift shift
~~~~~~~~~~~

A residual carrier in bin k also means a code rate error, because carrier
aiding sets the code rate from the sub-band's Doppler word. One bin is
``P*Rc/(128*SF)`` Hz, so over one bit of ``SF/Rc`` seconds the received code
falls behind the NCO by ``k*P*AID_RATIO / 2^31`` chips. SF cancels out. In
half chips, after n bits,

::

   s(n, k) = (n * k * P * AID_RATIO + 2^29) >>> 30

exactly, with ``>>>`` an arithmetic shift, so a half is rounded upwards. Here
n is the number of bits of the visit before bit m, that is ``n = m``, counting
skipped bits and the bits that pass during decisions, and it stops at 65,535.
The product needs 47 bits with the sign.

Cells
~~~~~

Cell ``(h, b)`` is accumulator address ``128*h + b``, 16 bits unsigned. The
accumulator is zero at the start of every dwell. For each stored bit m of a
dwell, every hypothesis h and bin b,

::

   h' = h + s(m, k(b))
   if 0 <= h' <= 31:  cell(h', b) <- min(65,535, cell(h', b) + pw_h[m][b])

and the power is dropped when h' is outside the block. For one bit and bin,
different h go to different cells, so the order of the additions does not
change the result. A cell therefore holds the energy of the code phase that
hypothesis h' had at pair 0 of the visit.

Dwells and decisions
--------------------

A dwell collects Q stored bits. The first dwell of a visit, the detection
dwell, starts at bit 0. A bit is stored when its FFT job is granted (see
Double buffer), and a bit that is not stored is skipped. The dwell ends with
its Q-th stored bit. The decision starts once that bit has been accumulated,
and the bits that pass meanwhile are neither requested nor stored, but n
still counts them.

Statistics
~~~~~~~~~~

The decision reads every cell twice in address order. The first pass finds
the sum ``T`` (28 bits) and the peak, the largest cell and, on a tie, the one
with the lowest address. The second pass forms the sum ``U`` of absolute
deviations and writes every cell to zero for the next dwell.

::

   mean   = T >> 12
   spread = U >> 12,    U = sum over cells of |cell - mean|

The test passes when

::

   256 * peak > 256 * mean + ALPHA * spread

Verification
~~~~~~~~~~~~

When the detection dwell passes and V > 0, the visit runs V verification
dwells at the same block and sub-band. Each starts with the first bit of the
visit that begins after the previous decision ends, and uses the same cell
frame (n still counts from bit 0 of the visit), so a real signal peaks in the
same cell. A verification dwell passes when its test passes, its peak
hypothesis lies within 2 of the detection peak ``h*`` (one chip) and its peak
bin within 1 of ``b*``, counted modulo 128. The visit is verified when every
verification dwell passes, or at once when V = 0. A failed dwell ends the
visit, and the search moves to the next one.

Handoff
-------

The search ends with ``weak_done[c]`` in the cycle after the prompt strobe of
pair ``u_d``. Pair ``u_c`` is the first pair whose prompt strobe comes after
the last decision ends, and ``u_d = u_c + 1``, so the unit has one chip to
work out the drift. The winning cell ``(h_f, b_f)``, with signed bin
``k_f``, is the peak of the last dwell of a verified visit. Let
``n_d = floor(u_c / SF)``, the bit of pair ``u_c`` (kept by the bit counter,
so no divider is needed), and

::

   T2 = (2*(16j + u_d + 1) + h_f - s(n_d, k_f)) mod 2,046

Then ``weak_target_chip = T2 >> 1`` and ``weak_target_frac = 128 * (T2 mod 2)``.
This is the received code chip that starts at the end of the prompt window of
pair ``u_d``, in whole and half chips. A testbench finds ``u_d`` by counting
the channel's prompt strobes from pair 0. As for the N-segment search, the
sequencer slews by ``weak_target_chip`` minus the NCO's chip index in the
``weak_done`` cycle, and ``weak_target_frac`` is an offset from the NCO's own
fraction, which moves the prompt onto an early-grid winner.

The Doppler word for PULL_IN is

::

   weak_dop_word = (W + ((k_f * STEP + 64) >>> 7)) mod 2^32

The handoff is as good as the winning cell. The hypotheses lie half a chip
apart and the bins one bin apart, so when the signal's own cell wins the
handoff is within about a quarter chip and half a bin of the received code
and carrier. At the weak signals the search is built for, noise can make a
neighbouring cell win the last dwell of a verified visit instead, and the
handoff is then up to three quarters of a chip or one and a half bins
off. The tracking loops with the settings for weak signals are held to pull
in from half a chip and half a bin (tracking specification, "Pull-in from
the weak search"), and a handoff beyond that may or may not pull in. A
channel that does not
reach TRACK is sent back to acquisition by ``LIMIT_PULL_IN`` (tracking
specification, "States and transitions") and searches again with fresh
noise. For example, at -35 dB chip SNR, SF 2,046 and spacing 13, stimulus
seeds 63 and 65 of ``make target-weak-track`` were handed over 0.530 chip and
0.56 bin off and reached TRACK 133 ms and 226 ms after PULL_IN.

When the search fails, after the last visit or at a visit whose SF is below
2,046, ``weak_done[c]`` comes in the cycle after the second prompt strobe of
the channel after the failure, with ``weak_found = 0``, and
``weak_target_chip``, ``weak_target_frac`` and ``weak_dop_word`` are 0.

The drift ``s(n_d, k_f)`` is reduced modulo 2,046 on the way, which is exact
for ``|s|`` up to 65,471 half chips.

Double buffer and FFT jobs
--------------------------

A weak FFT job is one bit's store plus its 32 transforms. At the prompt
strobe of the first pair of every bit of a dwell, until the dwell's Q-th bit
is stored, the search pulses ``weak_req`` in the next cycle. The arbiter
grants or refuses it in that cycle (``fft_weak_grant``):

* With the memory free, the request is granted and a job starts.
* While the weak search holds the memory and no FLL job waits, it is granted
  as a continuation of the job. The new bit is stored in the other half while
  the previous bit's transforms run.
* While an FLL job waits or runs, it is refused and the bit is skipped. The
  weak search finishes the transforms of the bit it stored and releases the
  memory, and the FLL job runs. After any FLL job, the arbiter gives the next
  weak request the memory before another FLL job.

The search does not request a bit whose half still holds a bit that is not
yet transformed and accumulated. That bit is skipped too. At SF 2,046 this
never happens, because one bit's transforms and accumulation take about
36,200 cycles and a bit lasts about 54,600.

The points of a stored bit are written while it is stored, and its last
partial sums are written during the first pair of the next bit, so the
transforms start about two chips after the bit ends. The search releases the
memory (``weak_release``) once the last cell of a bit is written, when no
later bit is being stored or waits for its transforms. A search that stops
or is aborted pulses ``weak_release`` in the stop cycle, whether it holds the
memory or not. This frees a job it holds and clears the arbiter's waiting
mark of a refused bit, so FLL jobs are never held back by a search that has
stopped. With no FLL job waiting, the job is never released within a dwell,
and no bit is skipped. An FLL job's data never
reaches the accumulator, because every point the search transforms was
written by the search within the same job.

The engine accepts the search's writes to the half that is not being
transformed while a transform runs, and its checker flags a write into the
half being transformed.

Multiple channels
-----------------

One channel's search runs at a time. A request rise is remembered until the
channel is served, and it is forgotten when the request falls or the channel
aborts. When the unit is free and several channels wait, it serves them
round robin, starting after the channel last served and with channel 0 after
reset. ``weak_grant[c]`` is high from the cycle after the search is taken up
to and including the cycle of its ``weak_done``.

Abort
-----

``seq_abort[c]`` follows the abort handshake of every shared unit. If channel
c is being served, the search stops at once. It makes no further write to the
FFT memory or the accumulator, and no Doppler set, status or ``weak_done``, and
a bit request due in the abort cycle is withdrawn. It pulses
``weak_release`` in the abort cycle, clears the channel's context and then
raises ``weak_abort_ack[c]`` one cycle after the abort rises, holding it
until one cycle after the abort falls. A channel that is waiting or not
served is acknowledged the same way. The accumulator is cleared by the
decision passes and by a clear pass of 4,096 cycles at the start of every
search, so nothing of an aborted search reaches the next one.

Upset check
-----------

The control state of the unit is checked for legal values every cycle.
Illegal values are a search state beyond the last one, a served or last
channel index beyond the last channel, an FFT job held while the unit is
idle, a bin read count above 128, a threshold step beyond the last, a
deviation pass past the last cell, a pair waiting with no pair in the rings,
a plain ring sweep past 16 steps, and a code load or a pair skip count above
its start value. An illegal value returns the unit to idle in the next cycle,
pulses ``weak_release``, drops the search and pulses ``weak_illegal``
and ``weak_fault[c]`` for the channel being served, or for every requesting
channel if the unit cannot tell. The sequencer then aborts and reacquires.

Status
------

``weak_stat`` carries four words per channel, updated at every decision of
that channel's searches and held otherwise, zero after a hard reset.

.. list-table::
   :header-rows: 1

   * - word
     - register
     - bits
     - content
   * - 0
     - ``CH_WEAK_RESULT``
     - 9:0
     - peak chip ``(16j + h div 2) mod 1,023`` at pair 0 of the visit
   * - 0
     - ``CH_WEAK_RESULT``
     - 23:16
     - peak fraction ``128 * (h mod 2)``
   * - 0
     - ``CH_WEAK_RESULT``
     - 30:24
     - peak bin b
   * - 0
     - ``CH_WEAK_RESULT``
     - 31
     - FOUND, the dwell passed (a verification dwell with its cell checks)
   * - 1
     - ``CH_WEAK_PEAK``
     - 15:0
     - peak cell
   * - 2
     - ``CH_WEAK_MEAN``
     - 15:0
     - mean
   * - 3
     - ``CH_WEAK_SPREAD``
     - 15:0
     - spread

Timing
------

Per stored bit the search writes 32 x 128 points and, per hypothesis, runs one
transform (862 cycles) and then reads its 128 bins, one every two cycles,
while the accumulator does a read and a write per bin (about 270 cycles). A
bit takes about 36,200 cycles of transforms and accumulation. A decision takes
the two passes, 4,096 and 8,192 cycles. At SF 2,046 and Q = 32 a dwell lasts
about 33 bits, 22 ms, so a full search of 64 blocks and 9 sub-bands takes
about 13 s.

Resources
---------

The search has one 4,096 x 16 single-port SRAM and no transform of its own.
The partial sums are two rings of 16 complex sums, time-shared at the chip
rate. Each pair's 32 products are added by two adders over 16 cycles, one ring
per grid, and at a partial sum boundary the rings rotate one after the other
so that the 32 finished sums go to the FFT memory one per cycle. With room for
one pair waiting, the rings rely on pairs 26 or 27 cycles apart, as the
channel's prompt strobes are in WEAK_SEARCH, where no slew moves its NCO
(front-end specification, "Chip spacing"). The bound checker flags a pair less
than 26 cycles after the prompt strobe before it. The early strobes may come
at any spacing, because a pair takes the last one. The power and the threshold
share one 17 x 17 multiplier, used twice per bin, and the drift shift takes
one adder per bin. The sub-band word, ``P*AID_RATIO`` and the handoff products
use one serial shift-and-add unit over nine cycles.
The rings hold 960 of the unit's roughly 2,400 flip-flops.

Test plan
---------

* The weak search alone for a dwell of Q bits: every bit is stored and
  transformed, and none is skipped.
* The weak search with an FLL job waiting at a bit start: the running
  transforms finish, the FLL job is served, the skipped bits are counted, and
  no accumulator ever sees FLL data.
* A bit refused during an FLL job, then the abort of the weak search while
  the next FLL request waits on the free memory: the FLL grant pulses two
  cycles after the abort rises (``weak_arb``).
* A client write to the half that is being transformed is flagged by the
  engine's checker.
* Partial sums, bins, cells with the drift shift, mean, spread and the
  decision match an independent model bit for bit, including a commit during
  a dwell and several programmed early-late spacings.
