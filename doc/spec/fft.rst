FFT engine and frequency acquisition
====================================

The FFT engine (``gb_fft``) is one radix-2 decimation-in-time butterfly working
in place on a 16,384-point complex memory. It serves whole jobs, one client at
a time: frequency acquisition (``gb_freq_acq``) for the FLL of either channel,
and the weak-signal search of the large build. A job owns the whole memory from
its grant to its release. Within a job the client writes points, starts one or
more transforms and reads the bins back.

Frequency acquisition captures 16,384 samples of the squared 5.12 Msps stream of
one channel, transforms them, finds the strongest bin, interpolates between
bins and hands the DDC a Doppler step. One bin of the squared spectrum is
312.5 Hz, which is 156.25 Hz of carrier and exactly 8,192 LSBs of the 32-bit
carrier FCW.

Memory
------

The data memory is four single-port banks of 2,048 words by 64 bits
(``gb_ram_sp``, one IHP SG13G2 1P 2048x64 macro each). A word holds two points.
A point is 32 bits, the real part in bits [31:16] and the imaginary part in
bits [15:0], both two's complement.

Point address ``p`` (14 bits) is placed as follows, with ``m = p[13:1]``:

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - half of the word
     - ``p[0]`` (1 selects bits [63:32])
   * - bank
     - ``{m[12], m[12] ^ m[11] ^ ... ^ m[0]}``
   * - word
     - ``m[10:0]``

The parity bit puts the two points of every butterfly with a span of 2 or more
in different banks, and the two points of a span-1 butterfly share a word, so
a butterfly never waits for a bank.

Client port
-----------

Both clients have the same port. The engine listens to the port of the current
owner only.

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``wr_valid``, ``wr_addr``, ``wr_data``
     - in
     - 1, 14, 32
     - write one point
   * - ``start``
     - in
     - 1
     - start a transform (one-cycle pulse)
   * - ``log2n``
     - in
     - 4
     - transform size, 7 to 14
   * - ``scale_fixed``, ``sched``
     - in
     - 1, 14
     - scaling mode and fixed schedule
   * - ``weak_base``
     - in
     - 14
     - first point of the transform (weak-signal search only)
   * - ``rd_valid``, ``rd_addr``
     - in
     - 1, 14
     - read one point
   * - ``release``
     - in
     - 1
     - end of the job (one-cycle pulse)
   * - ``fft_wr_ready``
     - out
     - 1
     - a write is accepted in this cycle
   * - ``fft_rd_ready``
     - out
     - 1
     - a read is accepted in this cycle
   * - ``fft_done``, ``fft_exponent``
     - out
     - 1, 5
     - transform finished (one-cycle pulse), scaling steps taken
   * - ``fft_rd_data_valid``, ``fft_rd_data``
     - out
     - 1, 32
     - read data
   * - ``fft_illegal``, ``fft_fault``
     - out
     - 1, NCH
     - upset check, see below

``fft_wr_ready`` and ``fft_rd_ready`` are high while a job is granted and no
transform runs. During a weak job ``fft_wr_ready`` also stays high while a
transform runs, so that the next bit can be stored in the other half of the
memory (point address bit 13) while the previous bit is transformed. Such a
write must go to the half that ``weak_base`` does not select. The engine drops
a write into the half being transformed, so the transform is never corrupted,
and the engine's checker flags it as a client error. A write is accepted in a
cycle with ``wr_valid`` and ``fft_wr_ready``, a read in a cycle with ``rd_valid`` and ``fft_rd_ready``, one
of each kind per cycle at most. If the owner asserts ``wr_valid`` and
``rd_valid`` in the same cycle, the write is accepted and ``fft_rd_ready`` is
low, so the read waits. The data of an accepted read appears on ``fft_rd_data``
with ``fft_rd_data_valid`` exactly two cycles later, in order, one per cycle at
full rate. The engine never clears the memory, so a zero-padded transform needs
its zeros written.

Writes are in natural sample order and reads in natural bin order. With
``L = log2n``, a write to ``wr_addr = n`` stores the point at
``p = {n[13:L], bitrev_L(n[L-1:0])}``, where ``bitrev_L`` reverses the order of
L bits. ``log2n`` is sampled with every write, so the client must hold it
steady through its writes. A read of ``rd_addr = p`` returns point ``p`` as it
is stored. The transform of size ``N = 2^L`` works on points
``{base[13:L], i}`` for ``i = 0 .. N-1``, where ``base`` is ``weak_base`` for the
weak-signal search and 0 for frequency acquisition. The low L bits of
``weak_base`` are ignored. After the transform, bin k sits at point
``{base[13:L], k}``.

``start`` is accepted only while a job is granted and no transform runs.
``log2n``,
``scale_fixed``, ``sched`` and ``weak_base`` are sampled with it. A write
accepted in the same cycle as ``start`` is part of the transform. While the
transform runs ``fft_rd_ready`` is low, and so is ``fft_wr_ready`` except
during a weak job as above. ``fft_done`` pulses in the cycle
after the last butterfly result is written, and ``fft_exponent`` is valid from
that cycle until the next ``start``. Values of ``log2n`` below 7 are treated as
7, and values above 14 as 14.

A ``release`` from the owner ends the job in the following cycle. A release
during a transform stops the transform without ``fft_done``.

Transform arithmetic
--------------------

Every value below is an integer and every shift is arithmetic. ``round_k(x)``
is ``(x + 2^(k-1)) >> k``, which rounds halves upwards.

Twiddle factors
~~~~~~~~~~~~~~~

Twiddles are indexed on a circle of 16,384 steps. Index ``t`` in 0 to 8,191
stands for ``exp(-j*2*pi*t/16384)`` and is formed from two small tables with 18-bit
values scaled by 2^16. The tables hold, with ``round(x) = floor(x + 0.5)`` in
double precision:

.. list-table::
   :header-rows: 1

   * - table
     - entries
     - value
   * - ``CC[a]``
     - a = 0 .. 32
     - ``round(65536 * cos(pi*a/128))``
   * - ``CS[a]``
     - a = 0 .. 32
     - ``round(65536 * sin(pi*a/128))``
   * - ``FS[b]``
     - b = 0 .. 63
     - ``round(65536 * sin(pi*b/8192))``
   * - ``FD[b]``
     - b = 0 .. 63
     - ``round(65536 * (1 - cos(pi*b/8192)))``

The largest ``FS`` is 1,583 and the largest ``FD`` is 19, so the tables hold
2,146 bits in all. A twiddle is built by folding the angle into the first
octant and rotating the coarse table entry by the fine one:

1. ``q = t[12]``, ``u = t[11:0]``.
2. If ``u < 2048`` then ``v = u`` and ``swap = 0``, else ``v = 4096 - u`` and
   ``swap = 1``. Now ``v`` is 0 to 2,048.
3. ``a = v >> 6`` and ``b = v & 63``.
4. ``c = round_16(CC[a]*(65536 - FD[b]) - CS[a]*FS[b])`` and
   ``s = round_16(CS[a]*(65536 - FD[b]) + CC[a]*FS[b])``.
5. If ``swap`` then ``(cu, su) = (s, c)``, else ``(cu, su) = (c, s)``.
6. If ``q = 0`` then ``(wr, wi) = (cu, -su)``, else ``(wr, wi) = (-su, -cu)``.

For example ``t = 0`` gives ``(65536, 0)`` and ``t = 4096`` gives
``(0, -65536)``. Over all indices the twiddle differs from
``65536*exp(-j*2*pi*t/16384)`` by at most 1.56 in either part.

Butterflies
~~~~~~~~~~~

The transform runs ``L`` stages, s = 0 to L-1. Stage s pairs the points at
offsets ``i`` and ``i + h`` with ``h = 2^s``, for every ``i`` whose bit s is 0,
and uses the twiddle index ``t = (i mod h) << (13 - s)``. With the first point
``(ar, ai)``, the second ``(br, bi)`` and the twiddle ``(wr, wi)``:

::

   pr = br*wr - bi*wi
   pi = br*wi + bi*wr
   first'  = ( sat(round_{16+sc}(ar*65536 + pr)), sat(round_{16+sc}(ai*65536 + pi)) )
   second' = ( sat(round_{16+sc}(ar*65536 - pr)), sat(round_{16+sc}(ai*65536 - pi)) )

``sc`` is the stage's scaling bit and ``sat`` clamps to -32,768 .. 32,767. Each
output has exactly one rounding. The order of the butterflies within a stage
does not change the result.

Scaling
~~~~~~~

With ``scale_fixed = 1``, stage s takes ``sc = sched[s]`` (bits at and above L
are ignored), and ``fft_exponent`` is the number of ones in ``sched[L-1:0]``.
The weak-signal search uses this mode so that every transform of every bit
shares one scale.

With ``scale_fixed = 0`` the transform uses block floating point. Stage s takes
``sc = 1`` exactly when one of the points it reads has a real or imaginary part
outside -8,192 .. 8,191, and ``sc = 0`` otherwise. For stage 0 the points read
are the points written since the grant or since the last ``start``, whichever
came later, so the client must write every point of the transform. For stage
s > 0 they are the outputs of stage s-1. ``fft_exponent`` is the number of
stages that scaled.

In both modes the outputs approximate ``X[k] / 2^e``, where
``X[k] = sum_n x[n]*exp(-j*2*pi*k*n/N)`` is the DFT of the points as written and
``e = fft_exponent``.

Error bound
~~~~~~~~~~~

Let ``U_s`` be the number of stages after stage s that did not scale. When no
output saturated, every output bin lies within

::

   E = 1.5 * sum_{s=0}^{L-1} 2^(U_s)

LSBs, measured as the modulus of the complex difference, of ``X[k] / 2^e``
computed in double precision. When every stage scales the bound is ``1.5*L``,
21 LSBs at 16,384 points. In block floating point no output saturates as long
as every input part lies within -16,384 .. 16,383, because an unscaled stage
reads only parts below 8,192 and a scaled stage does not raise the largest
modulus. The fixed schedule gives no such guarantee, and its user must choose
the schedule for its input range.

Timing
~~~~~~

The engine reads both points of a butterfly in one cycle and writes both
results in another, with reads in even and writes in odd cycles counted from
the start, so reads and writes never meet on a bank. Stage 0 needs no
multiplier and does two butterflies per read cycle. Between stages the
pipeline drains, which adds four cycles per stage. From the cycle of an
accepted ``start`` to the cycle of ``fft_done`` takes

::

   cycles(L) = 2 + N/2 + (L - 1)*N + 4*L

.. list-table::
   :header-rows: 1

   * - log2n
     - points
     - cycles
     - cycles per butterfly
   * - 7
     - 128
     - 862
     - 1.92
   * - 10
     - 1,024
     - 9,770
     - 1.91
   * - 14
     - 16,384
     - 221,242
     - 1.93

Job arbiter
-----------

The requesters are ``seq_fll_req[c]``, a level from each channel's sequencer,
and ``weak_req``, a one-cycle pulse that the weak-signal search raises at the
start of a bit. An FLL job is one capture, one transform and one peak search,
all done by frequency acquisition for the granted channel. A weak job is one
bit's PMF store and its 32 transforms. The rules, evaluated every cycle:

1. The memory is free when no job is held. A release or an abort frees it in
   the following cycle.
2. A ``weak_req`` is granted in its own cycle (``fft_weak_grant`` high) when
   the memory is free. It is also granted while the weak search already holds
   the memory and no channel has ``seq_fll_req`` high, and the weak job then
   continues for another bit without a release. Such a continuation in the
   cycle of the weak search's own ``release`` voids the release. Otherwise the
   request is refused and that bit is lost to the weak search. In the small
   build ``weak_req`` is ignored.
3. A ``weak_req`` in the cycle after the weak search's own ``weak_release``
   is refused when some channel c had ``seq_fll_req[c]`` high and
   ``seq_abort[c]`` low in the release cycle and still has in the cycle of
   the request. The memory then goes to that channel by rule 5. Without this
   rule a weak search that asked again right after each release would win the
   free memory every time and hold off the FLL requests without bound.
4. A ``weak_req`` refused while an FLL job holds the memory marks the weak
   search as waiting. While it waits and the memory is free, no FLL job is
   granted, so the weak search gets the next bit. The mark is cleared at the
   end of a cycle with a weak grant or with ``weak_release``. The weak search
   pulses ``weak_release`` in every cycle in which it stops, also when it
   holds no job, so the mark never outlives the search that set it. A
   time-out after 2^20 free cycles also clears the mark. It only ends a mark
   set by an upset, and is never reached in operation.
5. Otherwise, when the memory is free, no ``weak_req`` is granted and some
   channel c requests with ``seq_abort[c]`` low, one channel is granted. The
   choice is round-robin, starting at the channel after the last one granted
   and at channel 0 after reset. ``fft_fll_grant`` pulses in the
   cycle after the decision, with the channel on ``fft_grant_chan``, and the
   job is held from that cycle.

The FLL requests therefore wait a bounded time. From the first cycle in
which channel c has ``seq_fll_req[c]`` high and ``seq_abort[c]`` low, at most
four jobs hold the memory before its grant, and they come in this order at
worst: the job in progress, a weak job, an FLL job of the other channel and a
second weak job. Apart from the cycle between a release and the next
decision, the memory is free between them only while the weak search waits
for its next bit start after a refusal (rule 4). An FLL request that was
waiting in the cycle of a weak job's release is granted two cycles after it,
unless the other channel goes first by the round robin.

An abort never holds an FLL job back. If the weak search stops in
cycle *a* (the abort of its channel rises, its request falls, or it finds an
illegal value), the mark is gone after cycle *a*. A channel whose
``seq_fll_req`` is high and whose abort is low is then decided in cycle
*a + 1* if the memory is free, and its ``fft_fll_grant`` pulses in cycle
*a + 2*. If a job holds the memory in cycle *a*, the grant pulses two cycles
after that job's release, as for any FLL request. In operation the mark
lasts at most until the weak search's first bit start after the memory is
freed, because a search that was refused keeps requesting until the bits of
its dwell are stored.

``fft_busy`` is high from the grant cycle up to and including the cycle of the
release. Because a ``weak_req`` that is not refused by rule 3 wins against
FLL requests in the same cycle, and an FLL grant blocks a weak request in the
cycle after, the two kinds of job never overlap. The release of one job and a
grant never fall in one cycle.

Abort
-----

``seq_abort[c]`` is a level. If channel c holds the FLL job, the engine stops
the transform at once, writes nothing further, frees the memory in the next
cycle and never pulses ``fft_done`` for it. Frequency acquisition drops the
capture or search without any Doppler step or report. Both units raise their
acknowledge (``fft_abort_ack[c]``, ``fqa_abort_ack[c]``) one cycle after
``seq_abort[c]`` rises and drop it one cycle after it falls. A channel that
holds no job is acknowledged the same way, and no channel is granted while its
abort is high.

Upset check
-----------

The ownership state of the arbiter and the control state of the engine are
checked for legal values every cycle. Illegal values are two owners at once,
a grant pulse without an FLL owner, a channel index beyond the last channel, a
weak owner in a build without the weak search, an engine that runs or issues
without an owner or without running, an engine that runs with nothing left to
issue and an empty pipeline, a pipeline busy while the engine is stopped, a
stage gap count of 3, a transform size outside 7 to 14, and a stage index at
or beyond the transform size. A job that holds the memory too long is illegal
too. The limit is 2^20 cycles for an FLL job, about twice the longest one, and
2^22 cycles since its last grant for a weak job while an FLL request waits.
A weak job with an FLL request waiting ends within two bits, 1.7 million
cycles at SF 30,690. These limits end an owner whose client lost its job to
an upset, which would otherwise hold the memory for ever.

In the cycle of an illegal value ``fft_illegal`` pulses, no job is granted,
and in the next cycle the arbiter and the engine are idle, the job has ended
without ``fft_done`` and the waiting mark of the weak search is cleared.
``fft_fault[c]`` pulses with it for the channel of an FLL job, and for every
channel when the weak search held the memory or no single owner can be
named. The core passes ``fft_fault[c]`` on to the sequencer only while
channel c is in FREQ_ACQ or WEAK_SEARCH (``seq_fll_req[c]`` or
``seq_weak_req[c]`` high), the only states in which it can hold an FFT job,
so an FFT upset never restarts a tracking channel. The owner's sequencer then
aborts and reacquires as after a loss of lock.

Frequency acquisition
---------------------

Capture
~~~~~~~

On ``fft_fll_grant`` for channel c (with ``seq_abort[c]`` low), frequency
acquisition latches that channel's ``reg_fll_weight`` (w, 9 bits, 256 = 1.0),
``reg_fll_lock_bound`` (B, 8 bits, in 1/16 of a bin) and
``reg_fll_peak_log2`` (L, 3 bits). It then takes the next
16,384 samples with ``ddc_fq_valid[c]`` high, starting in the cycle after the
grant. Sample n, with parts ``I`` and ``Q`` from ``ddc_fq_i`` and ``ddc_fq_q``,
is squared and written to ``wr_addr = n``:

::

   re = clamp(round_16(I*I - Q*Q))
   im = clamp(round_16(2*I*Q))

``clamp`` limits to -16,384 .. 16,383, the range for which block floating point
is safe. For example ``I = 4096, Q = 0`` gives ``(256, 0)``. The transform is
started with ``log2n = 14``, ``scale_fixed = 0``, as soon as the last sample is
written.

Peak search
~~~~~~~~~~~

After ``fft_done`` every bin k = 0 .. 16,383 is read once in order and its
power ``P[k] = re^2 + im^2`` (32 bits, unsigned) is formed. The peak ``k0`` is
the first bin holding the largest power, so a tie goes to the lower bin. The
neighbours wrap around: ``P[-1]`` is ``P[16383]`` and ``P[16384]`` is ``P[0]``.

The same pass adds up every bin into ``S = P[0] + ... + P[16383]``. The sum
is exact and unsigned, 46 bits wide, because a power is at most 2^31 and there
are 2^14 bins. Nothing is rounded or dropped.

Both squares of a bin have a multiplier of their own. One read returns both
parts, so they could share one over two cycles, but the search would then
read a bin every other cycle and hold the engine 16,384 cycles longer, which
would take a job to about 516,000 cycles.

Interpolation
~~~~~~~~~~~~~

For a tone between bins with an unwindowed transform, the magnitudes obey
``|X[k0+1]| / |X[k0]| = d / (1 - d)`` for a tone at ``k0 + d``. The fraction is
found from the powers with multipliers only. Let ``P0 = P[k0]``,
``PL = P[k0-1]`` and ``PR = P[k0+1]``.

* If ``PR > PL``, the side is +1 and ``Pn = PR``.
* If ``PL > PR``, the side is -1 and ``Pn = PL``.
* If they are equal, ``j = 0``.

Otherwise ``j`` is the number of m in 1 .. 32 for which

::

   (2m - 1)^2 * P0 <= (129 - 2m)^2 * Pn

which is the test ``d <= (2m - 1)/128`` at the midpoint between steps of 1/64
bin. The fraction is ``delta = side * j / 64``.

The passing m always form the run 1 .. j, so we find j by a binary search
instead of testing all 32 values. The first test is at m = 32, and a pass
there gives j = 32. Otherwise j starts at 0, and m = j + 16, j + 8, j + 4,
j + 2 and j + 1 are tested in turn, each pass moving j up to the m tested.
For a tone at d = 0.3, m = 32 fails, 16 passes, 24 and 20 fail, and 18 and 19
pass, so j = 19, the same count as the 32 single tests. Each test takes eight
cycles on one shared multiplier (both squares, then the four 16-bit halves of
the two products, then the sum and the comparison).

Update and report
~~~~~~~~~~~~~~~~~

The signed peak bin is ``k = k0`` for ``k0 < 8192`` and ``k = k0 - 16384``
otherwise. In 1/64-bin units the offset is ``F = 64*k + side*j``, and one bin is
8,192 FCW LSBs, so the outputs are:

.. list-table::
   :header-rows: 1

   * - output
     - value
   * - ``fqa_dop_delta``
     - ``(w*F + 1) >> 1``, which is ``w/256 * (k + delta) * 8192`` rounded
       half up
   * - ``fqa_upd_estimate``
     - ``F * 128``, the unweighted offset in FCW LSBs
   * - ``fqa_upd_in_bound``
     - 1 when the update is accepted and ``|F| < 4*B``, which is
       ``|k + delta| < B/16``

A positive offset means the carrier sits above the NCO, so the Doppler word
must grow. Because the DDC mixes with ``exp(-j*phase)``, a residual carrier at
``+f`` Hz appears at ``+2f`` after squaring, in bin ``k = f / 156.25``.
For example a residual of +468.75 Hz peaks at bin 3 with ``delta = 0`` and
gives ``F = 192``, an estimate of 24,576 and, with ``w = 192``, a step of
18,432.

An update is accepted only when its peak stands out of the noise floor:

::

   P[k0] * 2^14 >= S * 2^L

that is, the peak is at least 2^L times the mean bin power. Both sides are
compared exactly (53 bits). Because the peak is never below the mean, L = 0
accepts every update.

When the update is accepted, ``fqa_dop_add_valid[c]`` pulses for one cycle
with ``fqa_dop_delta``. In the next cycle ``fqa_upd_valid[c]`` pulses with
``fqa_upd_in_bound`` and ``fqa_upd_estimate``, together with ``fqa_release``.
A rejected update sends no ``fqa_dop_add_valid``, so the Doppler word stays
where it is, but ``fqa_upd_valid[c]`` and ``fqa_release`` still pulse at the
same time as for an accepted one, with ``fqa_upd_in_bound = 0``. The
sequencer therefore counts it toward the update limit, and it breaks the run
of in-bound updates. ``fqa_dop_delta`` and ``fqa_upd_estimate`` take their
values from the peak in both cases. The three values hold until the next
update. None of the pulses appears in a cycle in which ``seq_abort[c]`` is
high.

We need the test because an update in noise alone moves the Doppler word by
a random bin, hundreds of kHz rms at the reset weight, and nothing else would
stop the word from walking off over a long reacquisition.

Settings
~~~~~~~~

``CH_FLL`` holds the settings of frequency acquisition. It is shadowed.

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - reset
     - use
   * - ``WEIGHT``
     - 8:0
     - 192
     - w, update weight, 256 = 1.0
   * - ``PEAK_LOG2``
     - 11:9
     - 6
     - L, peak-to-mean ratio of an accepted update, as a power of 2
   * - ``LOCK_COUNT``
     - 15:12
     - 3
     - in-bound updates in a row for lock, 0 counts as 16
   * - ``LOCK_BOUND``
     - 23:16
     - 8
     - B, lock bound in 1/16 bin
   * - ``UPDATE_LIMIT``
     - 31:24
     - 40
     - updates before the update limit, 0 counts as 256

The reset value of ``PEAK_LOG2`` (a ratio of 64) comes from the ratio
``P[k0] * 2^14 / S`` measured on the FLL subsystem testbench. In noise alone
it was 10.6 on average and 15.7 at most over 267 updates. With the signal at
-10 dB chip SNR, over 392 updates of trials spread across +-800 kHz, it was
never below 1,316. So 64 rejects noise with a margin of 4 and accepts the
weakest signal update with a margin of 20.

These ratios come from a run that the repository does not reproduce, because
no test or make target prints the ratio. ``make target-fll`` runs its trials
with the reset value and measures lock only.

Timing
~~~~~~

An FLL job takes about 500,000 cycles or 6.1 ms. The steps and their
cycles are below, worst case, for neighbours that differ:

.. list-table::
   :header-rows: 1

   * - step
     - cycles
   * - grant to the first sample
     - 1 to 16
   * - the other 16,383 samples, one every 16 cycles
     - 262,128
   * - last sample to its write (three products on one multiplier)
     - 5
   * - last write to ``start``
     - 1
   * - transform, ``start`` to ``fft_done``
     - 221,242
   * - read and search, ``fft_done`` to INTERP (one bin a cycle)
     - 16,390
   * - interpolation and update, INTERP to ``fqa_release``
     - 55
   * - the whole job, grant to ``fqa_release``
     - at most 499,837

The 55 cycles after the search are 53 in INTERP (one for the side, six tests
of eight cycles, one for the offset and three for the weighted step), one in
UPDATE and one in REPORT. When the neighbours are equal, the tests are
skipped and the 55 become 7. The freq_acq test (``make test``) asserts the
five cycles from a sample to its write and the 53-cycle bound of INTERP.

Upset check
~~~~~~~~~~~

Every code of the state register names a state, so frequency acquisition
checks its state against a job flag, an update flag, its sample and bin
counters and the step counters of its two shared multipliers every cycle
(``fqa_state_bad``). A state after the search needs every
bin returned, and REPORT, the one state that sends results, needs the update
flag that UPDATE sets. So a flip from XFORM to REPORT, which would send the
Doppler update of the last job, raises ``fqa_illegal`` (bit 3 of
``SEU_ILLEGAL``) and ``fqa_fault`` for the channel instead, and the unit
returns to IDLE without an update. The full list of illegal values is in
Single-event upsets, "Frequency acquisition".

Resources
---------

.. list-table::
   :header-rows: 1

   * - unit
     - SRAM
     - multipliers
   * - ``gb_fft``
     - four 2048x64 single-port banks
     - 4 of 16x18 for the butterfly, 4 of 17x11 or 17x5 for the twiddle
   * - ``gb_freq_acq``
     - none
     - 1 of 16x16 for the square, 2 of 16x16 for the power, 1 of 17x15 for
       the interpolation and the update
