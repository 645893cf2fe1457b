Receive front end
=================

Each receive channel has its own front end, built from three units that run
at the sample rate: ``gb_ddc`` mixes the ADC samples to baseband and
integrates them over chips, ``gb_agc`` turns the chip sums into 4-bit codes,
and ``gb_trk_chan`` runs the code NCO and the code generators, tells the DDC
where chips begin and correlates the chip codes with the local code. The
units talk over the per-chip handshakes below, all in the one clock domain.

We count samples from reset. Sample 0 is the ``adc_data`` value present at
the first rising clock edge at which ``rst_n`` is high and the channel clear
``seq_chan_clear`` is low, and sample *s* is the one *s* cycles later. Cycle
*s* is the clock cycle that ends with that edge. The channel clear is the
sequencer's soft reset of the channel, which drives the ``reg_srst`` port of
each unit and falls with ``SRST_ACK`` (tracking specification, "Soft
reset"). A hard reset or the channel clear, held for at least one cycle,
returns every register of these units to its reset value, so counting starts
again from 0.

Notation: ``floor`` rounds toward minus infinity, ``>>>`` is an arithmetic
shift, ``sat_n(x)`` clamps *x* to the n-bit two's complement range, and
``mod`` gives a result in ``[0, m)``.


Digital down-converter
----------------------

Carrier NCO
~~~~~~~~~~~

The carrier phase θ is a 32-bit register, 0 after reset. In every cycle

``θ[s+1] = (θ[s] + reg_if_fcw + D[s]) mod 2^32``

where ``D[s]`` is the Doppler word (``ddc_doppler_fcw``) in cycle *s*. Sample
*s* is mixed with ``θ[s]``.

The 140 MHz IF is sampled at 81.92 MHz and appears at 23.84 MHz with its
spectrum inverted. The reset value of ``reg_if_fcw`` (0x4A80_0000) is exactly
23.84 MHz. Because of the inversion, an RF Doppler shift of +f shows up as
-f at the ADC, so the Doppler word that cancels it is
``D = -f * 2^32 / 81.92 MHz``. The Doppler word always has the sign of the
alias, not of the RF.

Sine table
~~~~~~~~~~

The top ten phase bits ``p = θ[31:22]`` select the table entry. The quadrant
is ``q = p[9:8]`` and the address is ``a = p[7:0]``. The quarter-wave table
holds 256 unsigned 9-bit entries

``T[a] = round(511 * sin(2π (a + 0.5) / 1024))``, for a = 0 .. 255,

rounded to the nearest integer (no entry lies on a tie). The half-step offset
makes the quarter exactly symmetric, so ``T[255 - a]`` is the cosine of the
same angle. T[0] is 2 and T[255] is 511. Sine S and cosine C are then

.. list-table::
   :header-rows: 1

   * - q
     - S
     - C
   * - 0
     - ``T[a]``
     - ``T[255-a]``
   * - 1
     - ``T[255-a]``
     - ``-T[a]``
   * - 2
     - ``-T[a]``
     - ``-T[255-a]``
   * - 3
     - ``-T[255-a]``
     - ``T[a]``

Mixer
~~~~~

Baseband is ``x * exp(-jθ)``, with *x* the 10-bit signed ADC sample. The two
products are 19-bit signed and are rounded to 13 bits by adding half an LSB
and shifting:

* ``mi[s] = (x[s] * C + 32) >>> 6``
* ``mq[s] = (-(x[s] * S) + 32) >>> 6``

Both lie in -4088 .. 4088, so nothing saturates here, even at ADC full scale.

Chip integrate-and-dump
~~~~~~~~~~~~~~~~~~~~~~~

There are three integrators, one per grid (early, prompt and late), each with
an I and a Q accumulator of 18 bits. The strobe of a grid
(``trk_early_stb``, ``trk_prompt_stb``, ``trk_late_stb``) high in cycle *k*
means that sample *k* is the first sample of a new chip on that grid. In that
case the accumulator's contents, which are the sum of the samples from the
previous strobe of the grid up to sample *k-1*, are dumped, and the
accumulator restarts with sample *k*. Otherwise sample *k* is added. Every
addition saturates, ``acc = sat_18(acc + m)``.

The dump of a strobe in cycle *k* appears on ``ddc_<grid>_i/q`` with
``ddc_<grid>_valid`` high in cycle *k + 4*, for one cycle. The outputs hold
their value until the next dump of the grid. The accumulators are 0 after
reset, so the first dump of each grid after a reset holds a partial chip.

Frequency path
~~~~~~~~~~~~~~

The frequency path decimates ``mi`` and ``mq`` by 16 in two steps. The first
is a third-order CIC decimator by 8 with a differential delay of 1. Its
output *m* is

``c[m] = Σ_{j=0..21} h[j] * mi[8m + 7 - j]`` (and the same for Q),

where h is the convolution of three boxcars of length 8, the coefficients of
``((1 - z^-8) / (1 - z^-1))^3``: 1, 3, 6, 10, 15, 21, 28, 36, 42, 46, 48, 48,
46, 42, 36, 28, 21, 15, 10, 6, 3, 1. The sum is 512, so the CIC grows the
signal by 9 bits, and c fits in 22 bits for every input. The registers use
modulo 2^22 arithmetic, which gives the exact sum. Samples before sample 0
count as 0.

The second step is a half-band decimator by 2, with integer taps
b = 3, 0, -25, 0, 150, 256, 150, 0, -25, 0, 3 (a gain of 512). Its output *n*
is

``y[n] = Σ_{i=0..10} b[i] * c[2n + 1 - i]``

``ddc_fq_i[n] = sat_16((y[n] + 2^14) >>> 15)`` (and the same for Q).

The DC gain from ``mi`` to ``ddc_fq_i`` is therefore 512 * 512 / 2^15 = 8.
The largest ``mi`` (4,088) gives 32,704, and a real full-scale tone at the NCO
frequency (``mi`` about 2,040) gives about 16,330. The negative taps can
overshoot, which is why the last step saturates.

``ddc_fq_valid`` is high for one cycle every 16 cycles (5.12 Msps), with
``ddc_fq_i`` and ``ddc_fq_q`` of the same output. Output *n* is valid in
cycle ``16n + 32``. The two halves of a pair are always taken from the same
output.

Doppler word
~~~~~~~~~~~~

The Doppler word D is a 32-bit register in the DDC, 0 after reset, shown on
``ddc_doppler_fcw``. Apart from the sequencer's set, it has one writer at a
time, chosen by ``seq_dop_owner``:

.. list-table::
   :header-rows: 1

   * - owner
     - write
     - effect
   * - FQA (1)
     - ``fqa_dop_add_valid``
     - ``D = (D + fqa_dop_delta) mod 2^32``
   * - LOOP (2)
     - ``loop_dop_wr_valid``
     - ``D = loop_dop_word``
   * - WEAK (3)
     - ``weak_dop_set_valid``
     - ``D = weak_dop_set_word``

A write in cycle *k* is seen on ``ddc_doppler_fcw`` from cycle *k + 1*, so
the step from ``θ[k+1]`` to ``θ[k+2]`` is the first to use it. A write from
a unit that is not the owner is ignored, and the unit's checker flags it.
Owner NONE (0) accepts no writes. The word wraps modulo 2^32 and never
saturates.

The sequencer has its own port, ``seq_dop_set_valid`` with
``seq_dop_set_word``, and a set gives ``D = seq_dop_set_word`` whatever the
owner. The sequencer decides the ownership itself and sends a set only on a
state entry, when no other writer is active. It carries the centre word on
every entry into FREQ_ACQ or WEAK_SEARCH and the weak search's word at its
handoff. If a set meets an accepted write from the owner in the same cycle,
the set wins, and the checker flags the meeting. A soft reset wins over all
of them and clears the word.

Doppler phase
~~~~~~~~~~~~~

``ddc_dop_phase`` is a 64-bit accumulator of the Doppler word alone, with 32
bits of whole cycles above 32 bits of fraction. It is 0 after reset, and in
every cycle

``P[s+1] = (P[s] + sign_extend_64(D[s])) mod 2^64``.

The output in cycle *s* is ``P[s]``. Only a hard or soft reset clears it.
The whole cycles, bits 63:32, are held in three copies (see the upset
protection below). A
change of owner, rate or sequencer state never reloads it, nor the carrier
NCO.


Automatic gain control
----------------------

The AGC quantizes each chip dump d (18-bit signed) to a 4-bit two's complement
code v in -8 .. 7, which stands for the odd level ``L = 2v + 1`` (so -15 ..
+15). The quantizer is mid-rise and symmetric about -1/2, and its step is
``4G`` dump LSBs, where G is the 12-bit gain word ``agc_gain``:

* ``a = d`` if d >= 0, else ``a = -d - 1`` (the one's complement, 0 .. 131,071)
* ``u = min(7, floor(a / (4G)))``, that is the count of j in 1 .. 7 with
  ``a >= 4jG``
* ``v = u`` if d >= 0, else ``v = -u - 1``

A larger G is a coarser step and gives smaller codes. With G = 0 every code
is at full scale (u = 7). For example, with G = 256 (step 1,024) the dump
2,500 gives u = 2, v = 2, L = +5, and the dump -2,500 gives a = 2,499, v = -3,
L = -5.

The dump of every grid is quantized with the gain of the cycle in which it
arrives, and the codes appear on ``agc_<grid>_i/q`` with
``agc_<grid>_valid`` one cycle after ``ddc_<grid>_valid``. The outputs hold
until the next chip of the grid.

Gain control
~~~~~~~~~~~~

The gain follows the mean magnitude of the prompt chips. Over a window of
``N = 2^reg_agc_window`` prompt chips the AGC sums ``M = Σ (|L_I| + |L_Q|)``
and compares it with the target ``T = (reg_agc_target + 10) * N``. The target
therefore asks for a mean level magnitude of ``(reg_agc_target + 10) / 2``
per component, 5 at the reset value, which suits Gaussian noise well (a step
of about σ/3). At the end of a window, and only then, G changes:

.. list-table::
   :header-rows: 1

   * - condition (first that holds)
     - new G
   * - ``M >= 2T``
     - ``2G``
   * - ``2M < T``
     - ``G >> 1``
   * - ``8M > 9T``
     - ``G + max(G >> 4, 1)``
   * - ``8M < 7T``
     - ``G - max(G >> 4, 1)``
   * - otherwise
     - G

The result is clamped to 1 .. 4,095. A window ends with the prompt chip that
brings the chip count to N or beyond, and the count and sum then restart
from 0. The count is compared with the value of ``reg_agc_window`` at that
chip, and T is formed from the values of ``reg_agc_window`` and
``reg_agc_target`` at that chip too.
The new gain applies to dumps that arrive at the AGC two or more cycles after
the window's last prompt dump, so a dump of another grid arriving in the
cycle after it is still quantized with the old gain.

With ``reg_agc_freeze`` set, windows still run but G stays. With
``reg_agc_manual`` set, G follows ``reg_agc_gain`` one cycle later and is not
clamped, and manual has priority over freeze. At a window's end both bits are
read in the cycle after the window's last prompt dump reaches the AGC, the
cycle at whose end G changes. Leaving manual keeps the last G, and the
window in progress ends as usual. ``agc_gain`` is 256 (0x100) after reset,
the reset value of the register field.


Tracking channel
----------------

Code NCO
~~~~~~~~

The code phase is a 10-bit chip index n (0 .. 1,022), a 32-bit fraction f
and a 32-bit epoch count E, all 0 after reset. The rate is
``R = (reg_code_fcw + O) mod 2^32`` chips per sample in units of 2^-32, where
O is the last ``loop_code_offset`` taken with ``loop_code_valid`` (0 after
reset). An offset taken in cycle *k* is used from the step out of cycle
*k + 1*. The nominal ``reg_code_fcw`` is 0x0997_3333, which is
3.069/81.92 * 2^32.

In every cycle the fraction takes the rate and, in the cycle in which a slew
takes effect, the slew:

``f' = f + R + (slew_frac << 24)``, carry ``k = floor(f' / 2^32)`` (0 .. 2)

``t = n + k + slew_chips``

``(n, E) = (t mod 1023, E + floor(t / 1023))``, ``f = f' mod 2^32``

where ``slew_chips`` is signed (-1,024 .. 1,023) and ``slew_frac`` is in
1/256 chip. They come from ``seq_slew_chips`` and ``seq_slew_frac``, either in
the request cycle or later (see Slews below), and in every other cycle both
are 0. A positive slew moves the local code ahead, so it reaches a given
chip earlier. The epoch count wraps modulo 2^32 and counts down on a borrow.
For example, with n = 1,020, f = 0xF000_0000 and a slew of +3 chips and
128/256 at the nominal rate, f' = 0x1_7997_3333, so k = 1 and t = 1,024, and
the new phase is n = 1, E + 1, f = 0x7997_3333.

``trk_code_chip``, ``trk_code_frac`` and ``trk_code_epoch`` show n, f and E
of the current cycle. The phase of sample *s* is the code phase in cycle
*s*, and this is the phase of the prompt grid.

Gold code
~~~~~~~~~

The code is the XOR of two 10-stage LFSRs. Bit i-1 of a state or taps word
is stage i. At each step every stage i moves to stage i+1, and stage 1 takes
the feedback, which is the XOR of the stages whose tap bits are set. The
output of each LFSR is stage 10, and the code bit is the XOR of the two
outputs. Chip 0 is the output with both LFSRs holding their initial states
(``reg_g1_init``, ``reg_g2_init``), and chip m the output after m steps. The
reset taps 0x204 and 0x3A6 are x^10 + x^3 + 1 and
x^10 + x^9 + x^8 + x^6 + x^3 + x^2 + 1, both with all-ones initial states.
The generators are reloaded with the initial states after chip 1,022, so the
code has period 1,023 whatever the taps. A code bit 0 stands for +1 and 1
for -1.

Chip grids
~~~~~~~~~~

The early grid leads the prompt grid by δ and the late grid lags it by δ, in
code phase:

``δ = reg_spacing * reg_code_fcw`` (2^-32 chip units),

which is ``reg_spacing`` samples at the nominal chip rate. While
``seq_half_chip`` is high (the channel is in WEAK_SEARCH), δ is exactly half
a chip (0x8000_0000) whatever ``reg_spacing`` holds, so the early and prompt
grids give the weak search its hypotheses at half-chip spacing. δ must be less than
one chip. At the nominal rate this allows ``reg_spacing`` up to 26, and the
reset value 13 gives 0.487 chip. The product and δ are registered one after
the other, so δ follows a change of ``reg_spacing`` or ``reg_code_fcw`` two
cycles later and a change of ``seq_half_chip`` one cycle later. The early and
late strobes of the first eight cycles after a reset, and of the seven cycles
after a change of δ, are not defined (one extra strobe can appear, and the
hold-off of Chip spacing can then hold the next one), so the model should
not predict them.

Take the code phase as one extended number ``Φ = (1023E + n) + f/2^32``
(without the modulo of E). The grids' chip numbers are ``floor(Φ + δ)``
(early), ``floor(Φ)`` (prompt) and ``floor(Φ - δ)`` (late). A grid's strobe
is high in cycle *s* when its chip number in cycle *s* differs from that in
cycle *s-1*, and sample *s* is then the first of the grid's new chip. The
one exception is a change less than four cycles after the grid's last
strobe, whose strobe waits (see Chip spacing). The new chip has code index
``chip number mod 1023`` of its strobe's cycle, and it is despread with the
code bit of that index. A slew that moves a chip number gives one strobe,
however far it moves it.

The tracking generator holds the code at index n - 1 and looks up to four
chips ahead of it, so it serves every step of the NCO in one cycle, up to the
two chips of a carry with a slew fraction. A slew of whole chips needs more
time, which the next section describes.

Slews
~~~~~

A slew request is a cycle with ``seq_slew_valid`` high. A request of 0 chips
takes effect in its own cycle when no slew is pending, so the fractional slews
that the search makes between its passes move the NCO at once, as the search
expects. Every other request becomes the pending slew, and its chips and
fraction are held until it takes effect, exactly 352 cycles after its
alignment starts. Until then the NCO runs on without it.

While a slew is pending, the replay generator (the one that serves the
search's code loads) is loaded with the initial states and stepped, up to 4
chips a cycle, until it holds code index ``(n + slew_chips - 1) mod 1023``
for the NCO's current n, and it then follows the NCO's carries. In the cycle
in which the slew takes effect the tracking generator takes over the replay
generator's state, so every chip is despread with its own code bit, before
the slew and after it. From index 0 the replay generator needs at most 341
cycles at any rate, which 352 covers with some margin.

The alignment starts at the end of one cycle *a*, and the slew takes effect
in cycle *a + 352*:

* Normally *a* is the request cycle.
* A code load holds the replay generator from its ``srch_code_req`` cycle to
  the cycle before its last ``trk_code_valid``. A request in that time waits,
  and *a* is the last cycle of the load's hold.
* A ``srch_code_req`` in cycles *a + 1* to *a + 351* breaks the alignment
  off. The load runs as usual, the slew stays pending, and *a* becomes the
  last cycle of that load's hold. A ``srch_code_req`` in cycle *a* is the
  case above, and one in cycle *a + 352* leaves the slew alone.

For example, a request of +401 chips in cycle 1,000 with no load running takes
effect in cycle 1,352. If n is 880 in that cycle with a carry of 0, the NCO
moves to chip 258 and the strobes of the new chips come in cycle 1,353.

A request while a slew is pending replaces the pending slew and starts a new
alignment. In the cycle in which the pending slew takes effect, that slew is
still applied, and the request becomes the next pending slew. The sequencer
never sends a slew while one is pending, and the checker flags it. The only
place where it is expected is right after a reset, as described below.

Because a slew is an offset, the delay changes nothing in the phase that the
handoff leaves behind. The sequencer sends ``seq_slew_chips = d`` one cycle
after ``srch_done`` (or ``weak_done``), with d taken against
``trk_code_chip`` of the done cycle, and the slew takes effect 352 cycles
later. From then on the prompt phase is the target plus the chips that the
NCO's rate has carried it since the done cycle, the same as with an immediate
slew. The search's code load always ends before its first pass, so nothing
holds the replay generator at a handoff, and the weak search never uses it.
The loop becomes active when PULL_IN is entered, so its first dumps hold about
13 chips (352 cycles at the nominal rate) despread at the phase before the
handoff. They carry noise and no correlation peak, so they only add a little
noise to the first loop interval.

A hard or soft reset drops any pending slew and leaves a slew of 0 chips and
fraction 0 pending instead, with *a* the last cycle of the reset, so it takes
effect in cycle 351 when the first cycle out of reset is cycle 0. Its only
purpose is to align the tracking
generator, and until then the generator holds no valid state. Chips that
start in cycles 0 to 351 (or later, if a code load or a slew request comes in
that time) are despread with code bit 0. We keep this because those chips
never matter. The loops use dumps only once the channel is in PULL_IN, which
comes after a frequency acquisition and a search, thousands of chips after
the reset. A slew request in this time replaces the reset's slew, which is
the intended use of a replacement.

The sequencer's abort of the channel cancels a pending slew in the same way.
In the first cycle of a ``seq_abort`` pulse (high after a low cycle), a
pending slew is replaced by a slew of 0 chips and fraction 0, as if that cycle
held a request of 0 chips. Its alignment starts again with *a* that cycle, so
it takes effect in cycle *a + 352* (later if a code load intervenes, as
above) and moves nothing. Without this, a fault or an abort in PULL_IN within
352 cycles of a handoff would send the channel back to a search with the
handoff slew still pending, and the slew would land in the search's first
dwell. Two cases are left alone. A slew request in that cycle is taken as
usual, because the handoff sends its slew in the first cycle of the abort
that leaves the search. A pending slew that takes effect in that cycle is
still applied. Without a pending slew the abort changes nothing.

A soft reset loads ``reg_g1_init`` and ``reg_g2_init`` into both generators,
and a hard reset loads all ones. Taps and initial states should be changed
only while the channel is held in soft reset, because the generators take new
initial states only at their next reload.

Chip spacing
~~~~~~~~~~~~

The strobes of each grid are at least four cycles apart, whatever slews and
changes of δ the channel meets. At the code rates in use, far below a
quarter chip per sample, the NCO's own steps never come closer. A slew,
though, can move a chip number in the cycle after the grid's last strobe, or
leave the grid a cycle short of its next chip. So every grid has a
hold-off. A change of its chip number less than four cycles after its last
strobe is held until the fourth cycle, and the strobe then starts the chip
that the grid is on in that cycle. The chip before it gets four samples, and
the new chip loses up to three samples at its start. Only the strobes wait.
The NCO and ``trk_code_chip``, ``trk_code_frac`` and ``trk_code_epoch`` are
never held.

For example, a weak-search handoff slew of some whole chips and half a chip
takes effect in cycle *a + 352*, and the strobes of the new chips come in
cycle *a + 353*. If the half chip leaves the prompt fraction at 0.99 chip,
the NCO carries again in the next cycle. That strobe is held from cycle
*a + 354* to *a + 357*, so the chip that began in *a + 353* has four samples.

We keep the spacing at the source rather than make every consumer take any
spacing. The hold-off costs nine flip-flops, and one local property of it (a
grid strobes only four or more cycles after its last strobe) holds for every
slew, change of δ and reset, with no argument about the NCO, the sequencer
or the searches. Taking any spacing at the consumers would need a boundary
and mean update in every cycle in symbol sync, dump requests in the
correlators that can meet a chip in the same or the next cycle, and a faster
datapath in the N-segment search, each with a proof of its own.

The slews the channel gets give the strobes below. The figures are for the
nominal rate and the reset spacing of 13, and ``trk_chan`` (``make test``)
prints the closest strobes of each grid around each kind. Every slew that
the sequencer makes is sent 7 cycles after a prompt strobe, because the
searches end and slew with the chip sample of that strobe.

.. list-table::
   :header-rows: 1
   :widths: 30 26 44

   * - slew
     - takes effect
     - strobes
   * - none
     -
     - prompt strobes 26 or 27 cycles apart at code rates of 3.034 to
       3.151 Mcps
   * - sub-chip slew between N-segment passes, 0 chips and 1/K chip
     - at once, 7 cycles after a prompt strobe
     - the chip in progress ends 1/K chip early, 13 or 14 cycles long at
       K = 2, with no strobe held
   * - N-segment handoff, whole chips
     - 359 cycles after a prompt strobe, 12 or 13 cycles into a chip
     - the prompt strobe of the slew comes 12 or 13 cycles after the one
       before it, and an early or late strobe may be held
   * - weak-search handoff, whole chips and half a chip
     - 359 cycles after a prompt strobe, or at once with no whole chip
     - the half chip can leave the prompt grid less than a cycle short of
       its next chip, and that strobe is then held to four cycles, as in
       the example above
   * - 0 chips and fraction 0 after a reset or in the first cycle of an
       abort
     - 352 cycles after
     - no chip number moves and no strobe comes
   * - a change of δ (``reg_spacing``, ``reg_code_fcw`` or
       ``seq_half_chip``)
     - one or two cycles after
     - early and late grids only, whose strobes may be held

In CODE_SEARCH the only slews that move the NCO are the search's own
sub-chip slews, and in WEAK_SEARCH there are none, because a handoff slew
still pending when PULL_IN is left becomes one of 0 chips at the abort (see
Slews). Every consumer of the strobes relies on the spacing below and no
more:

.. list-table::
   :header-rows: 1
   :widths: 24 20 56

   * - consumer
     - strobes
     - spacing it relies on
   * - chip integrate-and-dump (``gb_ddc``)
     - all grids
     - any, one dump per strobe 4 cycles later
   * - AGC
     - all grids' dumps
     - any, one code per dump a cycle later, and a window counts the prompt
       dumps as they come
   * - correlators (``gb_trk_chan``)
     - all grids' codes
     - 4 cycles. A symbol boundary comes two cycles after the prompt code
       of the symbol's last chip and must come before the next one
   * - symbol sync
     - prompt
     - 4 cycles. A boundary and its mean update take two cycles, and the
       recovery pulse comes three cycles after a chip. A chip right after
       the end of a search level is kept out of the search at any spacing
   * - N-segment search
     - prompt
     - 26 cycles before every chip from chip 1 of a pass on, which
       CODE_SEARCH gives. Chip 0 of a pass may come early after the sub-chip
       slew and starts no correlation run
   * - weak-search filter bank
     - prompt and early
     - 26 cycles between prompt strobes, which WEAK_SEARCH gives, and any
       spacing of the early strobes
   * - measurement latch
     - none
     - any, because it reads the code phase, which the hold-off never
       delays

Chip codes and despreading
~~~~~~~~~~~~~~~~~~~~~~~~~~

For every prompt chip, one cycle after its ``agc_prompt_valid``:

* ``trk_chip_valid`` is high, with ``trk_chip_i/q`` equal to the prompt codes
  v and ``trk_chip_index`` equal to the chip's code index.
* ``trk_desp_valid`` is high, with ``trk_desp_i/q = L * c``, the prompt
  levels times the code sign, 5-bit two's complement odd values in
  -15 .. +15.

Correlators
~~~~~~~~~~~

The early, prompt and late correlators add ``L * c`` of their own chips, I
and Q apart, into 24-bit sums. Each addition saturates.

A dump is requested by a ``sym_boundary`` pulse, and also, when
``reg_dump_len`` is not 0, in the cycle after the prompt chip that makes the
count of prompt chips since the last dump equal ``reg_dump_len``. Two
requests in one cycle make one dump, and a request with no prompt chip since
the last dump is ignored. Let j be the code index of the last prompt chip
before the request. ``sym_boundary`` must come after the ``trk_desp_valid``
of the symbol's last chip and before the next one, and a prompt chip that
arrives in the cycle of a request belongs to the next dump.

The dump holds, for each grid, the chips up to and including the one with
index j:

* Prompt: every prompt chip since the last dump.
* Early: every early chip since the last dump, except that an early chip
  with index j+1 (mod 1023) that has already arrived goes to the next dump.
  The early grid leads, so chip j has always arrived and chip j+2 never has.
* Late: late chip j arrives up to δ after the prompt chip. If it has already
  arrived, the late sum closes at the request. Otherwise the late sum closes
  at the next arrival of a late or prompt chip. A late chip arriving then
  with index j is included, and any other chip goes to the next dump.

``trk_dump_valid`` is high for one cycle in the cycle after the late sum
closes, with the six sums on ``trk_early_i`` .. ``trk_late_q``. They hold
until the next dump. All sums then restart from the chips that were passed
on. Normally the dump comes at most δ plus 7 cycles after the request.

While symbol sync has no lock, a dump that would hold more than half a symbol
is also split at its middle for the early and late grids. Let H be
floor(SF/2), with SF the value of ``reg_sf`` clamped to 12 .. 30,690 as
symbol sync clamps it. A half dump is requested two cycles after the
``agc_prompt_valid`` of the prompt chip that makes the count of prompt chips
since the last dump equal H, if ``sym_lock`` is low in the cycle of that
``agc_prompt_valid``, no half dump has been requested since the last dump,
and the ``reg_dump_len`` count does not request a dump after the same chip.
H, ``sym_lock`` and ``reg_dump_len`` are all taken in that cycle, so a change
of ``reg_sf`` moves the half dump of the dump in progress only if the count
has not passed the new H, and never gives a second one. Symbol sync puts the
boundary of a symbol that ends with that chip in the same cycle, and a dump
request in that cycle makes a dump in place of the half dump. Otherwise a
symbol that ends H chips after the last dump would give a half dump and a
dump one cycle apart, and the loop processor would lose the half dump. A
half dump is not a dump for either count, and a dump request that follows it
before the next prompt chip still makes a dump. If the half dump still waits
for its late chip then, up to and including the cycle in which that chip
arrives, the two close together as one dump with
``trk_dump_half`` low, which holds every early and late chip since the last
dump, including an early chip that a slew brings in between the two
requests. A half dump closes the early and late sums exactly as a dump does, by the rules above
with j the code index of the last prompt chip before it, and comes out on the
same outputs with ``trk_dump_half`` high beside ``trk_dump_valid``. Its
prompt outputs hold the prompt sum in the cycle of its request. The prompt sum is not closed, so
the next dump's prompt holds every prompt chip since the last dump.
``trk_dump_half`` is low with every other dump.

Beside the prompt sum P, the prompt correlator keeps a second sum F, which
adds the same chips but takes those after a half dump with their sign
flipped (a chip in the cycle of the half request counts as after it). Both
restart at each dump. A dump gives as its prompt whichever of P and F has the
larger ``|I| + |Q|``, and P on a tie. With no half dump since the last dump F
equals P, so only a dump that follows a half dump can give F. Data that
change sign at the half then leave the whole coherent prompt in F, where P
would cancel, and data that change sign inside a half leave at least the
other half's prompt in the larger of the two.

For example, at SF 12 with ``reg_dump_len`` 0 and no lock, each symbol gives
a half dump after its sixth prompt chip, with early and late chips 1 to 6 of
the symbol, and a dump at the boundary, with early and late chips 7 to 12 and
prompt chips 1 to 12. With ``reg_dump_len`` 8 the half dump comes after chip
6, a dump after chip 8 and another at the boundary. With ``reg_dump_len`` 4
or 6 no half dump comes, because a dump is requested at or before chip 6.

Local code for the search
~~~~~~~~~~~~~~~~~~~~~~~~~

A pulse of ``srch_code_req`` with ``srch_code_start`` = S starts a code load
from the replay generator, so tracking is never touched. A load takes the
replay generator from a pending slew's alignment, as described under Slews. The second generator
is loaded with the initial states and stepped forward S chips, 4 per cycle,
and then ``trk_code_valid`` is high for exactly 256 consecutive cycles with
``trk_code_bit`` carrying code bits S, S+1, .. S+255, wrapping after 1,022.
The first bit appears no later than 260 cycles after the request. A request
during a load restarts the load. Between loads ``trk_code_valid`` is low.

The correlator sums and the chip in progress on each grid start from 0 and
index 0 after a reset, so the first chip of each grid and the first dump are
partial.

Limits and checks
~~~~~~~~~~~~~~~~~

The rate must stay below one chip per sample, which any 32-bit word does.
δ must stay below one chip, and the checker flags a larger value. Every
pipeline in these units has a fixed latency, so no unit ever stalls or
drops a chip.

The bound checkers also flag a Doppler word write from a unit that is not the
owner, a ``sym_boundary`` in the same cycle as an ``agc_prompt_valid``, a dump
request while the previous dump (other than a half dump) still waits for its
late chip, a half dump while ``sym_lock`` was high, a second half dump
between two dumps, a search code
load that is broken off or starts late, a chip dump that does not follow its
strobe by four cycles, a strobe or a chip code of a grid less than four cycles
after the grid's last one, a gain change inside an AGC window, a slew request
while a slew is pending (outside the time after a reset), a pending slew with
the replay generator neither aligning nor loading, and a replay generator that
is not at its index when its slew takes effect.

Logic size
~~~~~~~~~~

Per channel, the DDC has two 10 by 10 signed multipliers (the mixer) and two
copies of the 256-entry, 9-bit quarter-wave table (4,608 bits of constant
logic). The CIC and half-band use adders only, and the half-band computes one
tap per cycle with shift-and-add constants. It takes its tap from the CIC's
decimation count, so its only state besides the sums is one flag that holds it
off until the first odd CIC output after a reset. The AGC has no multiplier, and it
compares each dump with seven multiples of the step (42 comparators of 17
bits). The tracking channel has one 5 by 32 multiplier for δ, which only
changes with the registers, a tracking generator that steps up to two chips
per cycle and reads four ahead, and a replay generator that steps up to four
chips per cycle for the search's loads and the slews. The slew alignment
reuses the replay generator's index and bit counter and adds the 19-bit
pending slew and three flags, and the tracking generator keeps no index of
its own, because it always sits one chip behind the NCO. The strobe hold-off
adds three flip-flops a grid. The half dumps widen the prompt chip count to
14 bits, which saturates, and add two 14-bit comparators for the clamp of
SF/2, one for the count, five flip-flops and two 24-bit adders that join a
half dump's early sums with a dump that closes with it. The flipped prompt
sum F adds two 24-bit sums with their adders, four magnitudes, two 25-bit
adders and a comparator. Together these make the tracking channel about
18,500 µm² larger (123,177 µm² in the small build, ``make synth``).


Phase outputs and their latency
-------------------------------

The measurement latch and the return link take the channel's phase from the
outputs of ``gb_rx_chan`` and need to know which ADC sample each value
belongs to. The core wires the ADC pins straight to ``adc_data`` of each
channel, and nothing between ``adc_data`` and the outputs below is
registered on the way out of ``gb_rx_chan``, so every value seen in cycle *s*
refers to sample *s*, the ``adc_data`` value of the same cycle. The latency
is 0 cycles for all of them:

.. list-table::
   :header-rows: 1
   :widths: 26 12 62

   * - output in cycle *s*
     - latency
     - meaning
   * - ``trk_code_epoch``
     - 0
     - E of the prompt code phase of sample *s*
   * - ``trk_code_chip``
     - 0
     - n of the prompt code phase of sample *s*
   * - ``trk_code_frac``
     - 0
     - f of the prompt code phase of sample *s*, bits 31:24 in 1/256 chip
   * - ``ddc_dop_phase``
     - 0
     - P[s], the Doppler part of the phase θ[s] with which sample *s* is
       mixed
   * - ``ddc_doppler_fcw``
     - 0
     - D[s], the Doppler step from sample *s* to sample *s + 1*

The prompt code phase of sample *s* in chips is
``Φ[s] = 1023 E + n + f / 2^32``, so a latch taken in cycle *s* gives the
code phase of the sample that was on the ADC pins in that cycle, with no
correction, to 2^-32 chip. Sample *s* is the first sample of chip n exactly
when ``trk_code_chip`` changed between cycles *s - 1* and *s*, and a code
epoch of the local code is the cycle in which ``trk_code_epoch`` steps, with
``trk_code_chip`` 0. In TRACK this is the received code epoch at the pins to
within the loop's tracking error. With ``reg_if_fcw`` constant since reset, the carrier phase of sample *s* is
``θ[s] = (P[s] + s * reg_if_fcw) mod 2^32``, because θ and P take the same
Doppler word in every cycle and both start at 0.

The chip codes come later. The strobe of a grid is high in the cycle of the
first sample of a new chip (up to three cycles late when the hold-off of
Chip spacing holds it), the dump of the chip before it appears on
``ddc_<grid>_valid`` 4 cycles later, and its code appears on
``agc_<grid>_valid`` with ``agc_<grid>_i/q`` 5 cycles later. So a chip code
seen in cycle *c* is the sum of the samples of one chip, the last of which
is sample *c - 6*, and sample *c - 5* begins the grid's next chip.
``trk_chip_valid`` and ``trk_chip_index`` follow one cycle after
``agc_prompt_valid``. The test ``rx_phase`` checks all of these against a
code NCO and a mixer computed in its testbench from the formulas of this
section.


Upset protection
----------------

An upset in the sample path, the NCO accumulators, the strobe hold-off or a
correlator sum passes with the data and is repaired by the loops. Three kinds of front-end state
would keep an upset, so they are protected:

* The code epoch count E and the whole cycles of the Doppler phase are held
  in three copies each. Every cycle the bitwise majority of the copies is
  what the logic and the outputs use, and the next value computed from it is
  written to all three copies. One flipped bit in one copy is outvoted in
  the cycle it appears and overwritten at the next edge, so it never shows
  on ``trk_code_epoch`` or ``ddc_dop_phase``.
* The tracking generator is loaded from ``reg_g1_init`` and ``reg_g2_init``
  every time it passes chip 1,022, so a flipped LFSR bit gives wrong code
  bits for at most the rest of that code period.
* The search's replay generator is loaded from the initial states at every
  ``srch_code_req`` and at the start of every slew alignment, so a flipped
  bit spoils at most the load in progress, or, through the slew, the rest of
  the tracking generator's code period.

Each voted register is an instance of ``gb_vote_reg`` (see the upset
specification), whose copies ``copy0``, ``copy1`` and ``copy2`` load its one
next value. Synthesis would merge identical copies, so the synthesis script
keeps them by name, and fault-injection tests name them too. The paths below
are inside ``gb_rx_chan``:

.. list-table::
   :header-rows: 1
   :widths: 52 14 34

   * - register
     - bits
     - protection
   * - ``u_trk.u_code.u_trk_epoch``
     - 32
     - three copies, vote written back
   * - ``u_ddc.u_ddc_dop_cycles``
     - 32
     - three copies, vote written back
   * - ``u_trk.u_code.trk_gen1``, ``trk_gen2``
     - 10 each
     - reloaded at every code period
   * - ``u_trk.u_code.trk_load1``, ``trk_load2``
     - 10 each
     - reloaded at every load

The test ``rx_upset`` flips one bit of one copy for one cycle, 60 times at
seeded random cycles, and checks the code and Doppler phase of every sample
against its own NCO model. It flips one bit of each tracking LFSR in the
middle of a code period and checks that prompt chips are despread wrongly
until the reload and correctly for the whole next period, and it does the
same for each replay LFSR during a load and the load after it.
