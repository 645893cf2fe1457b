Return link
===========

The return-link modulator (``gb_tx_mod``) sends AOS transfer frames to the
ground on a spread BPSK signal. Software writes whole frames, FECF included,
into a two-slot frame FIFO over APB. The modulator puts the ASM in front of
every frame, sends an idle frame whenever no data frame is waiting, runs the
bit stream through the same rate 1/2, K = 7 convolutional code that the
receive decoder undoes, spreads every coded symbol over SF chips of its own
Gold code and hands one chip level per clock to the carrier unit
(``gb_tx_carrier``), which puts it on the DAC pair. Its code NCO can be
slaved to a receive channel, so the ground measures the two-way range from
the transmitted code phase, and the carrier can follow a receive channel's
carrier by a turnaround ratio, so the ground measures two-way Doppler.

Everything after the FIFO runs at the symbol rate or slower, so one bit-serial
datapath does it. At SF 12 a coded symbol lasts 12 chips, about 320 cycles,
and at SF 30,690 about 819,000 cycles.

We number cycles as the front-end specification does, and the DAC sample of
cycle *s* is the value on ``dac_i`` during cycle *s*.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 8 12 50

   * - port
     - dir
     - width
     - use
   * - ``clk``, ``rst_n``
     - in
     - 1
     -
   * - ``reg_tx_ctrl``
     - in
     - 5
     - ``TX_CTRL``: [0] ENABLE, [1] SRST, [3] SLAVE_EN, [4] SLAVE_CH
       (bit 2 is not used here)
   * - ``reg_tx_sf``, ``reg_tx_frame_len``
     - in
     - 15, 11
     - active ``TX_SF`` and ``TX_FRAME``
   * - ``reg_tx_code_taps``, ``reg_tx_code_init``
     - in
     - 32, 32
     - G1 in bits 9:0, G2 in bits 25:16, as for the receive code
   * - ``reg_code_fcw``
     - in
     - 32
     - nominal code rate word, used until the first slaved cycle
   * - ``reg_tx_wr_valid``, ``reg_tx_wr_data``
     - in
     - 1, 32
     - FIFO write, only in a cycle with ``tx_wr_ready`` high
   * - ``tx_wr_ready``
     - out
     - 1
     - a write in this cycle is taken
   * - ``trk_code_chip``, ``trk_code_frac``, ``trk_code_epoch``
     - in
     - 10, 32, 32
     - code phase of the slave channel (the epoch count is not used)
   * - ``loop_code_offset``
     - in
     - 32
     - not used, because the rate is taken from the phase
   * - ``seq_track``, ``loop_code_lock``
     - in
     - 1, 1
     - slave channel in TRACK, and its code lock
   * - ``tx_frame_boundary``
     - out
     - 1
     - a commit of ``TX_SF`` and ``TX_FRAME`` may be applied at the end of
       this cycle
   * - ``tx_status``
     - out
     - 32
     - ``TX_STATUS`` with bit 3 at 0
   * - ``tx_evt_frame``, ``tx_evt_idle``, ``tx_evt_slot_free``
     - out
     - 1
     - one-cycle pulses, see "Frame events"
   * - ``tx_chip_on``, ``tx_chip_neg``
     - out
     - 1, 1
     - chip level of cycle *s*, which the carrier puts on the DAC sample of
       cycle *s + 1*. ``tx_chip_on`` is 1 while frames are sent and
       ``tx_chip_neg`` is ``v``, see "Chip value and DAC sample"
   * - ``tx_code_chip``, ``tx_code_frac``, ``tx_code_epoch``, ``tx_slaved``
     - out
     - 10, 32, 32, 1
     - transmit code phase and slave flag
   * - ``tx_illegal``
     - out
     - 1
     - upset check pulse

The core selects ``trk_code_chip``, ``trk_code_frac``, ``trk_code_epoch``,
``loop_code_offset``, ``seq_track`` and ``loop_code_lock`` of channel
``TX_CTRL.SLAVE_CH`` (always channel 0 in the small build) with a plain
multiplexer, without a register, so they reach the modulator in the cycle
they describe. The delay below counts on that.

TX frame FIFO
-------------

The FIFO has two slots of 1,024 bytes in one single-port RAM of 512 words of
32 bits (``gb_ram_sp``). Slot *j* takes words 256 *j* to 256 *j* + 255.

Frame length
~~~~~~~~~~~~

The frame length ``L`` in bytes is ``TX_FRAME`` clamped to 8 .. 1,024, as in
the receiver. It counts the 6-byte AOS header and the 2-byte FECF and not the
ASM. A frame takes ``W = ceil(L / 4)`` words.

Writing a frame
~~~~~~~~~~~~~~~

Software writes a frame word by word at ``TX_FIFO_DATA``, first word first.
Frame byte ``k`` is bits ``8(k mod 4) + 7 .. 8(k mod 4)`` of word
``floor(k / 4)``, the byte order of the receive frame buffer. Lanes past the
end of the frame in the last word are not sent. The FIFO keeps a write slot
and a count of the words written into it. A write taken in a cycle stores the
word at that count. When the count then reaches ``W`` for the active
``TX_FRAME``, the frame is complete. The slot is marked full and keeps the
length ``L`` it was completed with, the write slot moves to the other slot
and the count returns to 0. A full slot is sent with its own ``L`` even if
``TX_FRAME`` changes meanwhile.

``tx_wr_ready`` is high when the modulator is out of reset (hard or soft, and
not in the first cycle after a hard reset) and the write slot is not full. A
write with ``tx_wr_ready`` low is not taken. The register block then drops
the word and counts it in ``TX_CNT_REFUSED``, and the interface section
gives the APB response. Because the write slot is never full while it is
being filled, only the first word of a frame can be refused for want of
room, so a refused frame is refused whole as long as software retries the
same word. For example, with two frames waiting, the first word of a third
frame is refused until the frame in the read slot has been sent.

Reading a frame
~~~~~~~~~~~~~~~

The modulator reads the slots in turn, starting with slot 0 after a reset.
The read of a word waits while the port is taken by a write, and APB writes
leave at least one free cycle between them, so every read completes within
two cycles, far ahead of the bit that needs it. Words are read once, and the
RAM keeps the last word read on its output.

Bit stream
----------

The modulator sends frames back to back, each one the 32 bits of the ASM
0x1ACFFC1D, most significant bit first, and then the ``8L`` bits of the frame,
each byte most significant bit first. Bit ``b`` of the frame (0 .. 8L-1) is
bit ``7 - (b mod 8)`` of frame byte ``floor(b / 8)``.

At the start of every frame the modulator decides what it sends: the frame
in the read slot if that slot is full, and otherwise an idle frame. The read
slot moves to the other slot when a data frame ends. The
decision is made in the cycle before the frame's first chip, so a frame
completed by a write in that cycle waits for the next frame. A data frame and
an idle frame therefore change places only between frames, and a frame is
never cut short except by a reset or an upset of the control state.

Idle frame
~~~~~~~~~~

An idle frame has the active length ``L`` and these bytes:

.. list-table::
   :header-rows: 1

   * - bytes
     - value
     - meaning
   * - 0, 1
     - 0x40, 0x3F
     - version 01 (AOS), spacecraft ID 0, VCID 63 (idle)
   * - 2 .. 4
     - 0x00
     - VC frame count 0
   * - 5
     - 0x00
     - signalling field
   * - 6 .. L-3
     - 0x55
     - idle data
   * - L-2, L-1
     - FECF
     - CRC-16 of bytes 0 .. L-3, high byte first

The FECF is the CRC of the back-end specification (polynomial 0x1021,
initial value 0xFFFF, no reflection, no final inversion). The modulator
computes it bit by bit as it sends the idle frame, so an idle frame always
passes the CRC check. For ``L = 8`` the frame is the header and the FECF,
0x40 0x3F 0x00 0x00 0x00 0x00 and then the CRC of those six bytes. The
ground tells idle frames from data by VCID 63. A data frame is sent exactly
as written, so software computes its FECF.

Convolutional code
~~~~~~~~~~~~~~~~~~

Every bit of the stream, ASM included, is encoded with the code of the
back-end specification, "Code and trellis". With ``b[k]`` the bit and
``u = b[k]*64 + b[k-1]*32 + ... + b[k-6]``, bit k gives two channel symbols
in this order: first ``parity(u AND 0x79)`` (G1, 171 octal), then
``NOT parity(u AND 0x5B)`` (G2, 133 octal, inverted). The encoder state holds
the last six bits. It is all zeros after a hard or soft reset and then runs
on across frames, idle frames and pauses of the transmitter, and nothing else
clears it. The receive decoder assumes no starting state and frame sync
resolves the polarity, so neither matters to a receiver.

Symbols and chips
-----------------

A channel symbol lasts SF chips, with SF the active ``TX_SF`` clamped to
12 .. 30,690. Symbol boundaries fall on chip boundaries. The modulator counts
the chips of the current symbol from 0, and the symbol ends with its chip
SF - 1, so the next chip starts the next symbol. The first symbol of a frame
is the G1 symbol of ASM bit 0.

Chip value and DAC sample
~~~~~~~~~~~~~~~~~~~~~~~~~

Chip ``n`` of a symbol ``d`` carries ``v = c(n) XOR d``, with ``c(n)`` the
code bit of code index ``n``. In cycle *s* the modulator shows the chip of
the code phase of cycle *s* on ``tx_chip_on`` (1 while frames are sent, 0
otherwise and in soft reset) and ``tx_chip_neg`` (``v``). The carrier unit
turns that level into the DAC sample of cycle *s + 1*, as "Carrier" below
gives.

With the carrier's phase at 0, which it keeps from reset while
``TX_COH_CWORD`` and ``TX_COH_CNUM`` are 0 and coherence is off, the pins
carry plain BPSK. ``dac_i`` of cycle *s + 1* is ``+A`` for ``v = 0`` and
``-A`` for ``v = 1``, where ``A`` is ``TX_AMP`` (0 .. 2,047) in cycle *s*,
and ``dac_q`` is 0. So code bit 0 and channel bit 0 are both +1, as the
receiver expects. While no frame is sent both pins are 0.

Start, stop and frame boundaries
--------------------------------

The transmitter starts when ``TX_CTRL.ENABLE`` is 1 outside reset. The first
frame then begins with the next transmit code epoch whose preceding cycle sees
``ENABLE`` set, so its first chip is chip 0 of the code. It stops at the end
of a frame if ``ENABLE`` is 0 in the frame's last cycle, so clearing
``ENABLE`` never cuts a frame. Frames written while the transmitter is stopped
wait in the FIFO. The code NCO runs whether or not frames are sent, so the
code phase stays continuous and slaved across a pause.

The next frame starts with the chip after the last chip of a frame's last
symbol. ``tx_frame_boundary`` is high in the first cycle of every frame (the
cycle whose code phase is the frame's first chip), and in every cycle in
which no frame is being sent, in reset included. The register block copies a
pending ``TX_SF`` and ``TX_FRAME`` commit at the end of such a cycle and at
no other time, so the new values take effect from the next cycle. Clearing
``ENABLE`` lets the frame in progress finish, so the flag, not ``ENABLE``,
says when a commit is safe. A commit in the first cycle of a
frame therefore applies to that whole frame. Its symbols have the new SF
(the first symbol ends at least 12 chips later), and an idle frame takes the
new ``L``. No other commit can reach a frame in progress.

Frame events
~~~~~~~~~~~~

When a frame's last symbol ends, one pulse is given in the following cycle
(the first cycle of the next frame, or the first cycle after the stop):
``tx_evt_idle`` for an idle frame, and ``tx_evt_frame`` together with
``tx_evt_slot_free`` for a data frame, whose slot is free from that cycle.
``tx_evt_frame`` and ``tx_evt_idle`` are counted in ``TX_CNT_FRAMES`` and
``TX_CNT_IDLE``, and ``tx_evt_slot_free`` raises the ``TX_SLOT_FREE``
interrupt. A frame ended by a reset or by an upset gives no
event.

Code generator
--------------

The Gold code is built exactly as the receive code of the front-end
specification, "Gold code", from the two 10-stage LFSRs with the taps and
initial states of ``TX_CODE_TAPS`` and ``TX_CODE_INIT``. Their reset values
(taps 0x204 and 0x3A6, initial states 0x3FF and 0x155) give a code of the
same family as the uplink's but not the same code. Chip 0 is the output with
both LFSRs in their initial states. In every cycle whose next chip index is
0 both LFSRs are loaded with the initial states, so they hold them
throughout chip 0, and at every other chip start they step once. This reload
at every transmit code epoch repairs any upset of the LFSRs within one code
period. New taps apply from the next chip and new initial states from the
next epoch, so software should change them only while the return link is
stopped or in soft reset.

Code NCO
--------

The transmit code phase is a chip index ``n`` (0 .. 1,022), a 32-bit
fraction ``f`` and a 32-bit epoch count ``E``, all 0 after reset, with the
units of the receive code NCO (chips, 2^-32 chip per sample for the rate). In
every cycle

``f' = f + step``, carry ``k = floor(f' / 2^32)`` (0 or 1)

``n = (n + k) mod 1023``, ``E = E + 1`` when ``n`` wraps to 0,
``f = f' mod 2^32``

The step is below one chip, so a chip lasts at least one cycle. A cycle whose
phase has a new chip index is a chip start, and the DAC sample of the next
cycle is the first sample of that chip. ``tx_code_chip``, ``tx_code_frac``
and ``tx_code_epoch`` show ``n``, ``f`` and ``E`` of the current cycle, the
phase of the DAC sample of the next cycle. ``E`` is never reloaded except by
a reset.

The step of cycle *s* is:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - mode in cycle *s*
     - step
   * - slaved (``M(s)``, below)
     - ``r(s) + c(s)``
   * - freewheel, a rate held
     - the held rate ``H``, the majority of its three copies
   * - freewheel, no rate held since reset
     - ``reg_code_fcw`` of cycle *s*

Turnaround ranging
------------------

Slave condition
~~~~~~~~~~~~~~~

The slave request ``q(s)`` is 1 in a cycle in which the modulator is out of
reset, ``TX_CTRL.SLAVE_EN`` is 1, ``seq_track`` is 1, ``loop_code_lock`` is 1
and ``TX_CTRL.SLAVE_CH`` is the same as in the cycle before (taken as 0
before the first cycle after a hard reset). The modulator
is in slaved mode in cycle *s*, ``M(s)``, when ``q(s-1)`` and ``q(s-2)`` are
both 1. In TRACK the receive code NCO takes no slews, so the phase moves
only by its rate in those cycles.

With ``n_r`` and ``f_r`` the receive chip index and fraction on the inputs,
the modulator registers them twice and forms in cycle *s*:

* the target phase ``T(s) = (n_T, f_T) = (n_r(s-2), f_r(s-2))``,
* the receive rate ``r(s) = (f_r(s-1) - f_r(s-2)) mod 2^32``, which is the
  receive step from cycle *s-2* to *s-1*, so ``T(s+1) = T(s) + r(s)``,
* the phase error ``e(s) = ((d + 512·2^32) mod (1023·2^32)) - 512·2^32``
  with ``d = (n_T - n)·2^32 + (f_T - f)``, the signed distance from the
  transmit phase to the target, in -512 .. +511 chips, so the shorter way
  round the code,
* the correction ``c(s)``, 0 after reset, with
  ``c(s+1) = clamp(e(s) - c(s), -B, +B)`` when ``M(s+1)`` is 1 and
  ``B <= r(s+1) <= 2^32 - 1 - B``, and ``c(s+1) = 0`` otherwise.
  ``B = 65,536`` (2^-16 chip per sample).

The rate condition keeps the slaved step inside 0 .. 2^32 - 1 without a
clamp. It only stops the steering at receive rates below 1,250 chip/s or
within 1/65,536 chip of one chip per sample, which no link uses.

Because ``e(s+1) = e(s) - c(s)`` in slaved mode, the correction is the error
still to remove after the one in flight, and the transmit phase closes the
error at ``B`` per cycle and then lands on the target exactly. Once
``e = 0`` the step equals ``r`` and the transmit phase stays on ``T(s)``,
the receive phase of two cycles before, in every later slaved cycle, whatever
the receive rate does.

The step differs from the receive rate by at most ``B`` in every slaved
cycle, which is 1/65,536 chip per sample, 1,250 chip/s or about 407 ppm of
the nominal chip rate, within the code Doppler a ground receiver tracks
anyway. The longest way back, 512 chips, takes 2^25 cycles (0.41 s). The
phase never jumps, because it moves only by the step, which is always a rate.

Turnaround delay
~~~~~~~~~~~~~~~~

The receive code phase on the inputs in cycle *s* is the phase of ADC
sample *s* at the pins, with latency 0 (front-end specification, "Phase
outputs and their latency"). When slaved with ``e = 0``, the transmit phase
of cycle *s + 2* is the receive phase of cycle *s*, and it modulates the DAC
sample of cycle *s + 3*. So the
return link's code, its chip boundaries and its epochs leave the DAC pins
exactly **3 samples** after the uplink's reach the ADC pins. For example, if
ADC sample 1,000 is the first sample of receive chip 0, DAC sample 1,003 is
the first sample of transmit chip 0. Any outside delay is added to this.

Freewheel and relock
~~~~~~~~~~~~~~~~~~~~

In every slaved cycle the held rate copies are written with ``r(s)``, so
``H`` is the last receive rate. When the slave condition drops (the channel
leaves TRACK or loses code lock, ``SLAVE_EN`` is cleared or ``SLAVE_CH``
changes) the correction is 0 from the next cycle and the NCO runs on at
``H``. The receive phase can then jump with the search's slews, and the
transmit phase does not follow it. When the channel is back in TRACK with
code lock, slaved mode returns two cycles later and the error closes at the
bounded rate as above. Before the first slaved cycle after a reset the NCO
runs at ``reg_code_fcw``.

Slave flag
~~~~~~~~~~

``tx_slaved`` in cycle *s + 1* is ``M(s)`` and ``e(s) = 0``, and
``TX_STATUS.STEERING`` in cycle *s + 1* is ``M(s)`` and ``e(s) != 0``. So the
flag is set only while the transmit epoch is at the stated delay from the
receive epoch, and ranging taken with it cleared is not two-way. The
measurement latch takes ``tx_code_*`` and ``tx_slaved`` in the same cycle,
and the phase is that of the DAC sample one cycle later.

Carrier
-------

The carrier unit (``gb_tx_carrier``) puts the chip on a carrier of its own.
Its frequency word per sample is ``C + σ·M·D/N``, where ``D`` is the Doppler
word of a chosen receive channel, ``M/N`` the turnaround ratio, ``σ`` = ±1
a sign for the spectral inversion between the two paths, and ``C`` a constant
that software derives from the frequency plan. Both words are in units of
fs/2^32, because the DAC runs on the ADC's clock. So in coherent mode the
downlink carrier follows the uplink carrier by exactly M/N, and the ground
measures two-way Doppler. We never divide in the sample path: a serial
engine divides once per change of ``D``, and the remainder is carried in a
residue, so the ratio is applied without drift.

The words come from ``TX_COH_CTRL`` (``EN``, ``SIGN``, ``CH``),
``TX_COH_RATIO`` (``M``, ``N``), ``TX_COH_CWORD`` (``C``) and
``TX_COH_CNUM`` (``K``, a numerator over ``N`` that gives ``C`` a fraction).
All four are shadowed and move to their active copies together at a commit
(below). ``σ`` is -1 when ``SIGN`` is 1 and +1 otherwise. Below, ``M``,
``N``, ``σ``, ``C``, ``K``, ``EN`` and ``CH`` are the active copies.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 32 8 12 48

   * - port
     - dir
     - width
     - use
   * - ``clk``, ``rst_n``
     - in
     - 1
     -
   * - ``reg_tx_srst``
     - in
     - 1
     - ``TX_CTRL.SRST``
   * - ``reg_tx_amp``
     - in
     - 11
     - ``TX_AMP``
   * - ``tx_chip_on``, ``tx_chip_neg``
     - in
     - 1, 1
     - chip level of the modulator
   * - ``reg_coh_en``, ``reg_coh_sign``, ``reg_coh_ch``
     - in
     - 1, 1, 1
     - active ``TX_COH_CTRL``
   * - ``reg_coh_m``, ``reg_coh_n``, ``reg_coh_cnum``, ``reg_coh_cword``
     - in
     - 12, 12, 12, 32
     - active ``TX_COH_RATIO``, ``TX_COH_CNUM``, ``TX_COH_CWORD``
   * - ``reg_coh_en_shadow``, ``reg_coh_sign_shadow``, ``reg_coh_ch_shadow``,
       ``reg_coh_m_shadow``, ``reg_coh_n_shadow``, ``reg_coh_cnum_shadow``
     - in
     - 1, 1, 1, 12, 12, 12
     - shadow copies, read by a commit job
   * - ``reg_coh_pending``
     - in
     - 1
     - carrier commit pending (``TX_STATUS.COH_PENDING``)
   * - ``ch_doppler_fcw``
     - in
     - 32·NCH
     - Doppler word of every channel (``ddc_doppler_fcw``), channel c in
       bits 32c + 31 .. 32c
   * - ``ch_track``, ``ch_carr_lock``
     - in
     - NCH, NCH
     - channel c in TRACK, and its carrier lock (``loop_carr_lock``)
   * - ``car_apply``
     - out
     - 1
     - load cycle of a commit job. The register block copies the four
       shadow words, with their parity bits, to the active copies at the end
       of this cycle and clears ``COH_PENDING``
   * - ``dac_i``, ``dac_q``
     - out
     - 12
     - DAC samples, registered
   * - ``car_phase``, ``car_residue``, ``car_src_word``
     - out
     - 32, 12, 32
     - ``P``, ``r`` and ``D_src`` of the current cycle
   * - ``car_follow``, ``car_hold``, ``car_pending``, ``car_n_zero``
     - out
     - 1 each
     - following, holding, ``S ≠ 0``, active ``N = 0``
   * - ``car_illegal``
     - out
     - 1
     - upset check pulse

The parameter ``NCH`` is the channel count. With one channel ``CH`` is
ignored and channel 0 is followed.

Phase and residue
~~~~~~~~~~~~~~~~~

The phase ``P`` is 32 bits, in units of 2^-32 cycle, and the residue ``r``
counts fractions of ``1/N`` of a phase LSB. The engine keeps ``q`` (32
bits) and ``s`` (12 bits), the quotient and remainder of
``σ·M·D_div + K`` by ``N`` for the word ``D_div`` it divided last, so that
``N·q + s = σ·M·D_div + K`` modulo ``N·2^32``. In every cycle *t* outside
reset

* ``P(t+1) = P(t) + C + q + Q + c`` modulo 2^32,
* ``r(t+1) = r(t) + s + R - c·N``,

with ``c = 2`` if ``r + s + R >= 2N``, ``c = 1`` if it is at least ``N``, and
``c = 0`` otherwise. ``Q`` and ``R`` are the repayment of a job's load cycle
(below) and 0 in every other cycle. While ``N = 0`` the coherent terms are
off: ``q``, ``Q``, ``s``, ``R`` and ``c`` count as 0, so ``P`` steps by ``C``
and ``r`` keeps its value.

``r`` stays below ``N`` in every cycle, except after a commit that lowers
``N`` below the ``r`` in hand. ``r`` then falls by at least 1 a cycle until it
is below ``N``, and ``P`` takes the carries meanwhile, so nothing is lost.
``r`` is never above 4,094, and 14 bits hold ``r + s + R``.

Followed word
~~~~~~~~~~~~~

The unit follows channel ``CH`` in cycle *t* when ``EN`` is 1, the
channel's ``ch_track`` and ``ch_carr_lock`` are both 1, and the unit is out
of reset. The followed word ``D_src`` is held in three copies
(``u_car_src``, a ``gb_vote_reg``), and its next value is

* 0 in reset,
* the commit job's word ``D_new`` in a commit's load cycle, even while the
  old ``EN`` is 0,
* 0 in any other cycle while ``EN`` is 0,
* ``ch_doppler_fcw`` of channel ``CH`` while following,
* its own majority otherwise, so the last followed word is held.

So ``D_src(t) = D(t-1)`` while following, and the downlink keeps its last
frequency while the channel is out of lock. ``D_src`` is 0 from reset or a
TX soft reset until the first lock, and the word is then ``C + K/N`` alone.

The error sum ``S`` (40 bits, two's complement) collects what the engine has
not divided yet. In every cycle ``S(t+1) = S(t) + D_src(t) - D_div(t) - S_take``,
where ``S_take`` is the ``S`` that a job took at its start, in that job's load
cycle, and 0 otherwise. The Doppler words ``D_src``, ``D_div`` and ``D_new``
are two's complement numbers here and in the divisions below, as in the DDC.
While ``N = 0``, ``S`` is cleared and ``D_div`` takes ``D_src`` in every
cycle (unless a job loads), because nothing needs dividing.

With these rules, in every cycle in which the ratio does not change,

``N·P + r + σ·M·S`` grows by exactly ``N·C + K + σ·M·D_src``

modulo ``N·2^32``. Summed from any start, ``N·P + r + σ·M·S = σ·M·ΣD_src +
(N·C + K)·t + constant``: the carrier phase is ``M/N`` times the followed
Doppler phase plus ``C + K/N`` per sample, with a pending error of
``σ·M·S/N`` phase LSB that the next job repays.

Engine
~~~~~~

The engine runs one job at a time. A job that starts in cycle *j* takes its
operands from the values of cycle *j* and loads its results at the end of
cycle *j + 53*. The repayment is part of the phase step of cycle *j + 53*,
and the new ``q``, ``s`` and ``D_div`` are in use from cycle *j + 54*, where
the engine is free to start the next job. A
job divides two numerators at once, one bit of the operand a cycle:

* ``σ_d·M_d·X_d + K_d`` by ``N_d``, giving ``q_new`` (modulo 2^32) and
  ``s_new``, with ``X_d`` the 32-bit word ``D_new``,
* ``σ_s·M_s·S_take`` by ``N_s``, giving ``Q`` (modulo 2^32) and ``R``.

Both quotients are floors, so the remainders lie in 0 .. N-1 whatever the
signs. A divisor of 0 gives 0 and 0. At the load the unit writes
``q ← q_new``, ``s ← s_new`` and ``D_div ← D_new``, adds ``Q`` and ``R`` in
that cycle's phase step and takes ``S_take`` off ``S``. For a job other than
a commit, ``D_new`` is ``D_src(j)``, both divisions use the active ``M``,
``N``, ``σ`` and the first has ``K_d = K``.

In a cycle in which the engine is free and the unit is out of reset, it
starts the first job that is due, in this order:

#. commit: ``reg_coh_pending`` is 1,
#. compare: ``N ≠ 0`` and ``D_src ≠ D_div``,
#. repayment: ``N ≠ 0`` and ``S ≠ 0``,
#. refresh: ``N ≠ 0`` and the refresh flag is set.

Every job divides ``D_new`` and repays ``S``, so the kinds differ only in
what started them. The refresh flag is set in reset, and then every 2^16
cycles by a 16-bit cycle counter when it wraps, and any job start clears it.
The counter is 0 in the first cycle out of reset, and the flag is set at the
end of every cycle in which the counter holds 2^16 - 1, even if a job starts
in that cycle.
So ``q`` and ``s`` are recomputed at least every 2^16 + 54 cycles, and the
first job after a reset is the refresh (or a pending commit).

A changed ``D_src`` is in ``D_div`` at most 108 cycles later: the job running
when it changes ends within 53 cycles, and the next job takes it. ``S``
therefore never holds more than two jobs' worth of differences,
``|S| < 108·(2^32 - 1) < 2^39``, however fast the word changes, and 40 bits
never wrap. The pending phase error ``σ·M·S/N`` is at most ``(M/N)·108·ΔD``
LSB for a word that changed by ``ΔD``. For example, a loop step of 1,000 LSB
(19 Hz) at 880/749 leaves at most 126,900 LSB (3.0·10^-5 cycle) pending, and
a job repays it within 108 cycles.

Commit
~~~~~~

A write of 1 to ``TX_CTRL.COMMIT`` sets ``COH_PENDING`` as well as the
modulator's own commit flag. The next job is a commit job, which takes the
new settings from the shadow copies:

* ``D_new`` is 0 if the shadow ``EN`` is 0, the shadow channel's
  ``ch_doppler_fcw`` if that channel is in TRACK with carrier lock in cycle
  *j*, and ``D_src(j)`` otherwise,
* ``M_d``, ``N_d``, ``σ_d`` and ``K_d`` are the shadow copies,
* ``M_s``, ``N_s`` and ``σ_s`` are the active copies, so the ``S`` pending
  at the start is repaid under the old ratio.

Its load cycle *e = j + 53* gives ``car_apply``. At the end of that cycle the
register block copies the shadow ``TX_COH_*`` words to the active ones, the
unit loads ``q``, ``s``, ``D_div`` and ``D_src`` with the job's results and
``D_new``, and the repayment enters the step of cycle *e* under the old
ratio. Cycle *e + 1* is the commit's effect cycle: from there on every
sample uses the new ratio, ``C``, ``K``, channel and ``EN`` together, and
no sample uses the new ratio on the old channel's word or the reverse. What
``S`` collected during the commit job is repaid by the next job, under the
new ratio. The relation above holds with the old ratio up to cycle *e* and
with the new ratio from *e + 1*, each with its own constant. ``P`` and ``r``
are not reloaded, so a commit moves the frequency and never the phase.

While ``COH_PENDING`` is set, a write to any ``TX_COH_*`` word is refused
with ``pslverr`` and changes nothing, so the shadow copies a commit job read
are the ones it applies. A commit becomes effective at most 108 cycles after
the ``COMMIT`` write (53 cycles for the job in progress, 54 for its own), and
``COH_PENDING`` reads 0 from the effect cycle on. A ``COMMIT`` write while
``COH_PENDING`` is set changes nothing for the carrier, except one in the
load cycle *e* itself. That write leaves ``COH_PENDING`` set, as for the
other commits, so a second commit job follows with the same shadow words.

Entering or leaving coherence (``EN``), a new channel, a new ratio and new
constant words all go through a commit. Software normally sets ``CH`` to
``TX_CTRL.SLAVE_CH``, so that code and carrier follow the same channel.

DAC samples
~~~~~~~~~~~

The sine table is the DDC's quarter wave without its half-step offset, so
that phase 0 gives exactly the amplitude and 0. It holds 256 unsigned 9-bit
entries

``T[k] = min(511, round(512·sin(2πk/1024)))``, for k = 0 .. 255,

so ``T[0] = 0``. With ``A`` the ``TX_AMP`` of the cycle, the magnitude for
``k`` = 0 .. 256 is

``V(0) = 0``, ``V(256) = A``, ``V(k) = (A·T[k] + 256) >> 9`` otherwise.

The top ten bits of a phase, ``p = P[31:22]``, give the quadrant
``p[9:8]`` and ``a = p[7:0]``, and the sine and cosine are

.. list-table::
   :header-rows: 1

   * - quadrant
     - sine
     - cosine
   * - 0
     - ``V(a)``
     - ``V(256 - a)``
   * - 1
     - ``V(256 - a)``
     - ``-V(a)``
   * - 2
     - ``-V(a)``
     - ``-V(256 - a)``
   * - 3
     - ``-V(256 - a)``
     - ``V(a)``

The DAC sample of cycle *s + 1* is formed in cycle *s* from the chip level
of cycle *s* and the phase of cycle *s - 1* (the table is read one cycle
ahead, so the chip-to-DAC latency stays one cycle):

* ``dac_i = cos``, ``dac_q = sin`` when ``tx_chip_on`` is 1 and
  ``tx_chip_neg`` is 0,
* ``dac_i = -cos``, ``dac_q = -sin`` when ``tx_chip_on`` is 1 and
  ``tx_chip_neg`` is 1,
* 0 and 0 when ``tx_chip_on`` is 0 or ``reg_tx_srst`` is 1,

with ``A`` taken in cycle *s* and ``sin``, ``cos`` from ``P(s - 1)``. The
registered table entries take those of phase 0 in a hard reset and in every
cycle of the TX soft reset, so the first sample after either reset has the
phase-0 values. At phase 0 the pair is (±A, 0), the plain BPSK sample of
the chip, and a positive word turns the pair counter-clockwise.

Reset
~~~~~

A hard reset and the TX soft reset clear ``P``, ``r``, ``q``, ``s``,
``D_div``, ``S``, ``D_src`` and the refresh counter, set the refresh flag,
and end any job in flight without a load. They hold so for as long as the
reset lasts. The soft reset leaves the register words alone, a pending
commit included, so the first job after it is that commit, or else the
refresh, which restores ``q`` and ``s`` for the ``K`` in force. The load
cycle itself still steps with the cleared ``q`` and ``s``, so the relation
holds again from the cycle after it. These are the only
reloads of ``P`` and ``r``.

Carrier status
~~~~~~~~~~~~~~

``car_follow`` is the follow condition of the cycle, ``car_hold`` is ``EN``
and not following, out of reset, ``car_pending`` is ``S ≠ 0`` and
``car_n_zero`` is active ``N = 0``. They show in ``TX_STATUS`` bits 8 to 10
and, with ``P``, ``D_src`` and ``r``, in measurement record words 16 to 18.

Upset protection
~~~~~~~~~~~~~~~~

The held word ``D_src`` has three copies with the majority written back in
every cycle, so one upset is outvoted at once. An upset of ``D_div`` starts
a compare job, one of ``S`` a repayment, and one of ``q`` or ``s`` lasts
until the next job, at most 2^16 + 54 cycles. Each costs a carrier error for
that time and leaves a constant phase offset. The engine's job counter and
job kind are checked in every cycle outside the soft reset. While the engine
is free both are 0. While a job runs the kind is one-hot over the four kinds
and the counter is *k* in cycle *j + k*, from 1 to 53. Any other pair gives
a one-cycle ``car_illegal`` (``SEU_ILLEGAL`` bit 13), and the engine is free
from the next cycle without loading anything. A pending commit then runs
next. The carrier words are register words with parity.

The registers are named as below inside ``u_tx_carrier`` of the core, so that
the tests can upset them and synthesis can keep the copies.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - register
     - bits
     - value
   * - ``u_car_src`` (``copy0`` .. ``copy2``)
     - 32
     - ``D_src``
   * - ``car_div_q``
     - 32
     - ``D_div``
   * - ``car_sum_q``
     - 40
     - ``S``
   * - ``car_quot_q``, ``car_rem_q``
     - 32, 12
     - ``q``, ``s``
   * - ``car_phase_q``, ``car_residue_q``
     - 32, 12
     - ``P``, ``r``
   * - ``car_count_q``, ``car_kind_q``
     - 6, 4
     - job counter and job kind (bit 0 commit, 1 compare, 2 repayment,
       3 refresh)

The upset tests ``top_seu_carrier_small`` and ``top_seu_carrier_large`` run
with the carrier's checker ``gb_tx_carrier_chk`` bound. Around each
injection they switch off only the properties that the upset breaks, through
the checker's flags ``relation_check``, ``division_check`` and
``word_check``, and turn them back on once the time below has passed after
the flip. Every other property stays on throughout.

.. list-table::
   :header-rows: 1
   :widths: 20 26 14 40

   * - upset
     - switched off
     - for
     - reason
   * - one copy of ``D_src``
     - none
     -
     - the vote repairs the copy at the next edge
   * - ``D_div``
     - ``a_relation``, ``a_division``
     - 110 cycles
     - ``S`` collects ``D_src - D_div`` with the upset word, and ``q`` and
       ``s`` no longer belong to ``D_div``, until the compare job loads
   * - ``S``
     - ``a_relation``
     - 4 cycles
     - the error sum jumps in one cycle, and the repayment keeps the
       relation
   * - ``q`` or ``s``
     - ``a_relation``, ``a_division``
     - 2^16 + 56 cycles
     - the phase steps with the upset word until the next job loads
   * - job counter or job kind
     - ``a_word_divided``
     - 110 cycles
     - the aborted job loads nothing, so a word that changed before it can
       wait one job longer than the 108-cycle bound

Frequency plan
~~~~~~~~~~~~~~

Let the uplink carrier be ``f_up + f_d`` with Doppler ``f_d``, and let the
transmit chain put a baseband frequency ``f_b`` at ``f_dn = f_LO + κ·f_b``,
with ``κ`` = +1 for a chain that keeps the spectrum and -1 for one that
inverts it. The receive Doppler word is ``D = -f_d·2^32/fs``, because the
receive alias is inverted. Coherence wants ``f_dn = (M/N)(f_up + f_d)``, so

* ``σ = -κ``,
* ``X = round(κ·(M·f_up - N·f_LO)·2^32/fs)``, an integer,
* ``C = floor(X/N)`` modulo 2^32 and ``K = X - N·floor(X/N)``.

The word is then exact to ``1/(2N)`` LSB. For example, at S band with
240/221, ``f_up`` = 2,034 MHz, ``f_LO`` = 2,200 MHz and ``κ = 1``,
``X = 1,960 MHz · 2^32/81.92 MHz = 102,760,448,000``, so ``C`` = 464,979,402
(0x1BB705CA), ``K`` = 158 and ``σ = -1``, and the baseband carrier sits at
8.868778 MHz. At X band with 880/749, ``f_up`` = 7,175 MHz and
``f_LO`` = 8,420 MHz, ``X = 389,021,696,000``, ``C`` = 519,388,112
(0x1EF53BD0) and ``K`` = 112, for 9.906542 MHz.

Coherence accuracy
~~~~~~~~~~~~~~~~~~

The carrier unit adds no error of its own. By the relation under "Followed
word", the phase is ``σ·M/N`` times the followed Doppler phase plus
``C + K/N`` per sample, up to the pending ``σ·M·S/N`` (below 3·10^-5 cycle in
tracking) and the 10-bit table. The DAC sample of cycle *s* carries
``P(s - 2)``, which follows the Doppler phase of ADC sample *s - 3*, so the
carrier leaves the pins 3 samples after the uplink reaches them, like the
code. What is left is the phase error of the receive carrier loop, which
reaches the DAC multiplied by ``M/N``. Its mean is a constant (the Costas
loop's half cycle and the steady error of a Doppler rate), so we specify the
wander of the DAC phase around the relation taken when coherence starts.

The pending error is repaid in one step, which matters when ``D_src`` jumps.
At a follow start, and at any other change of ``D_src``, ``S`` grows by the
change in every cycle until the next job starts, and that job repays
``σ·M·S/N`` in the phase step of its load cycle. This step is up to
``(M/N)·108·|ΔD|`` phase LSB, for example 2.2 cycles for a reacquisition
that moves the word from +790 kHz to -640 kHz at 880/749. The DAC phase
therefore catches up with the relation in one step, 54 to 108 cycles after
the change, and only then does the accuracy below apply.

We derive the loop's phase jitter at SF 12 with the reset loop registers and
0 dB chip SNR from the tracking specification. There, per interval of
``T`` = 2,563 cycles, ``K_P ≈ 0.046`` and ``K_I ≈ 0.0014``. As a second-order
loop that is ``ω_n·T = sqrt(K_I) = 0.037`` and a damping of 0.6, for a noise
bandwidth ``B_L·T = (ω_n·T/2)(ζ + 1/(4ζ)) = 0.019``. The scaled power can
raise both gains by a third, so we take ``B_L·T = 0.023``. The Doppler word's
jitter in TRACK, 3.4 Hz rms at 0 dB, comes from the proportional path, which
gives the phase noise of one interval's error as
``σ_m = 2π·T·3.4 Hz / K_P = 0.0145`` rad (the ideal ``1/(2·C/N0·T)`` at
79.1 dB-Hz gives 0.0140 rad). The loop passes
``σ_θ² = 2·B_L·T·σ_m²``, so ``σ_θ`` = 0.0031 rad, or 4.95·10^-4 cycle of the
uplink carrier.

The loop has not settled when it enters TRACK. The tracking specification
gives a frequency error of up to 54 Hz at the entry to TRACK at 0 dB, and the
carrier lock test leaves a phase error of up to about 23 degrees. The loop
works off both in a damped swing. Where the scaled power sits at the low end
of its range, both gains are two thirds of the figures above, the poles have
a magnitude of 0.985 and the time constant is 66 intervals (170,000 cycles).
From the worst corner of that start, the linear loop's swing stays below
10^-4 cycle of the uplink carrier from 455 intervals (1.17 million cycles)
after TRACK on. Coherence is therefore specified from 1,250,000 cycles after
the followed channel entered TRACK, and the bound below carries 10^-4 cycle
of swing left in the first block and 10^-4 in a later one. For example, in
``top_coh_small`` (seed 1) the receive phase error is about -0.02 cycle
43,000 cycles after TRACK, overshoots to +0.005 cycle some 200,000 cycles
later and is back within the jitter about 550,000 cycles after TRACK. That
path matches the linear loop with the run's scaled power (0.76 of the middle
of the range) to within the jitter.

The DAC phase less ``σ·(M/N)`` times the uplink carrier phase and less
``C + K/N`` per sample is averaged over blocks of 1,024 samples. With the
followed channel in TRACK at 0 dB chip SNR or more, SF 12 and the reset loop
registers, from 1,250,000 cycles after the channel entered TRACK, every
block mean must stay within
``(M/N)·(6·sqrt(2)·σ_θ + 2·10^-4) + 10^-4`` cycle of the mean of the first
block after coherence starts, and the phase must not slip. The factor
``sqrt(2)`` covers the jitter of the first block itself, 6 standard
deviations cover runs of some thousand blocks, ``2·10^-4`` cycle covers the
settling swing, and 10^-4 cycle covers what the table's rounding leaves in a
block mean. A block (12.5 µs) is short against the loop's correlation time
of about 1.4 ms, so the mean removes the rounding and keeps the jitter.
After the followed channel reacquires, or after a commit of another channel
or ratio, the same bound applies around a new constant, again from
1,250,000 cycles after that channel's entry to TRACK.

.. list-table::
   :header-rows: 1

   * - ratio
     - DAC phase jitter, rms
     - bound on a block mean
     - test
   * - 880/749
     - 5.8·10^-4 cycle
     - 0.0053 cycle (1.9°)
     - ``top_coh_xband_large``
   * - 240/221
     - 5.4·10^-4 cycle
     - 0.0049 cycle (1.8°)
     - ``top_coh_xband_large``, ``top_coh_small``

A slip of the receive loop by half a cycle moves the DAC phase by
``M/(2N)`` cycle, which is 0.087 cycle away from any half cycle at 880/749
and 0.043 cycle at 240/221, far outside the bound.

Status
------

.. list-table::
   :header-rows: 1
   :widths: 14 24 62

   * - bits
     - field
     - meaning
   * - 0
     - SLAVED
     - ``tx_slaved``
   * - 1
     - STEERING
     - slaved mode with a phase error still being closed
   * - 2
     - IN_RESET
     - the return link is in soft reset
   * - 3
     - COMMIT_PENDING
     - set by the register block
   * - 5:4
     - FRAMES
     - complete frames in the FIFO, the one being sent included (0 .. 2)
   * - 6
     - IDLE_FRAME
     - an idle frame is being sent
   * - 8
     - COH_FOLLOW
     - the carrier follows its channel (``car_follow``)
   * - 9
     - COH_HOLD
     - coherence is on and the carrier holds its last word (``car_hold``)
   * - 10
     - COH_N_ZERO
     - the active ``N`` is 0, so the carrier has no coherent term
   * - 11
     - COH_PENDING
     - set by the register block while a carrier commit is pending
   * - 24:16
     - WORDS
     - words written so far into the frame being filled (0 .. 255)

The other bits read 0.

Reset
-----

A hard reset and the soft reset ``TX_CTRL.SRST`` do the same to the
modulator. The soft reset is a level, held as long as software keeps the bit
set. Either one empties the FIFO (both slots free, a partial frame thrown
away, slot 0 next for writing and reading), stops the transmitter with the
chip level off, clears the encoder state, the code phase ``n``, ``f`` and
``E``, the correction, the held rate and the slave pipeline. The code
generators are loaded with the initial states in the first cycle out of
reset. The register block's counters and the other units are not touched by
the soft reset.

No port takes a transfer while the logic behind it is in reset:
``tx_wr_ready`` is low during either reset and in the first cycle after a
hard reset, and the FIFO RAM is neither read nor written then. After the
release the transmitter waits for ``ENABLE`` and the next transmit code
epoch, which comes 1,023 chips after the release (about 27,300 cycles at the
nominal rate).

Upset protection
----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - state
     - protection
   * - code generator LFSRs (``tx_gen1``, ``tx_gen2``)
     - reloaded from ``TX_CODE_INIT`` in every cycle of chip 0, so a wrong
       code lasts at most one code period
   * - held rate word and its valid flag
     - three copies each, in the voted registers ``u_tx_hold_rate`` and
       ``u_tx_hold_valid`` (``gb_vote_reg``, copies ``copy0`` to ``copy2``).
       In every cycle every copy is written with the new value in slaved
       mode and with the bitwise majority of the three otherwise, and the NCO
       uses the majority, so one upset is outvoted at once and repaired at
       the next edge
   * - code epoch count
     - three copies in the voted register ``u_tx_epoch``, each written with
       the majority plus the wrap in every cycle
   * - frame state ``tx_state``
     - legal-value check, see below
   * - FIFO contents
     - none, the frame's own FECF shows an upset on the ground
   * - chip index, fraction, correction, encoder
     - none. A phase upset while slaved is steered out at the bounded rate

``tx_state`` is IDLE (0), ASM (1) or BODY (2). If it holds 3, the modulator
gives a one-cycle ``tx_illegal`` pulse in that cycle and returns the state to
IDLE at its end. The frame in progress is abandoned without an event, a data
frame that was being sent stays in its slot and is sent again from the
start, and the transmitter restarts at the next transmit code epoch. Synthesis
must be told to keep the copies and the check, which it would otherwise
merge and remove.

Checks
------

The bound checker ``gb_tx_mod_chk`` asserts that no write is offered with
``tx_wr_ready`` low, that no write lands in a full slot, that a pending RAM
read completes before the bit that needs it, that the chip index stays below
1,023 and moves by at most one per cycle, that the step stays within ``B`` of
the receive rate in slaved mode, that ``tx_evt_slot_free`` comes only with
``tx_evt_frame`` and never with ``tx_evt_idle``, that ``tx_wr_ready`` is low
in soft reset, that ``tx_chip_on`` is 0 in soft reset and while no frame is
sent, that an illegal state is back at IDLE one cycle later, and that a
disagreement between the copies of the held rate or of the epoch count is
gone one cycle later.
