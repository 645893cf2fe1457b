#!/usr/bin/env python3
"""Writes the CLTU streams and expected pieces of the tc_smoke test.

The encoder and the decoder below follow the telecommand specification and
share nothing with the RTL. Run from the repository root:
python3 dv/tests/tc_smoke/tc_smoke_cases.py
"""

import os
import random

OUT = "dv/tests/cases/tc_smoke/tc_smoke_cases.svh"
START = 0xEB90
TAIL = [0xC5] * 7 + [0x79]
PIECE_MAX = 146
IDLE = 0x55

EVENT = {"ABORT": 1, "TRACK_LOSS": 2, "SYM_LOSS": 3, "COMMIT": 4, "UPSET": 5, "JOB_UPSET": 6,
         "LOCK_LEAVE": 7, "SRST": 8}
# A lock loss raises the sequencer's abort as it leaves TRACK, and only the
# soft reset bit marks a reset.
CAUSE = {"TAIL": 1, "REJECT": 2, "SYM_LOSS": 3, "TRACK_LOSS": 4, "ABORT": 5, "COMMIT": 6,
         "UPSET": 7, "JOB_UPSET": 7, "LOCK_LEAVE": 4, "SRST": 5}


def octet_bits(octets):
    return [(octet >> (7 - k)) & 1 for octet in octets for k in range(8)]


def poly_mod(bits):
    value = 0
    for bit in bits:
        top = (value >> 6) & 1
        value = ((value << 1) & 0x7F) | bit
        if top:
            value ^= 0x45
    return value


def parity(info):
    # x^7 m(x) mod g(x), highest power first
    return [(poly_mod(info + [0] * 7) >> (6 - k)) & 1 for k in range(7)]


def encode(info):
    return info + [bit ^ 1 for bit in parity(info)] + [0]


def syndrome(block):
    return poly_mod(block[:56] + [bit ^ 1 for bit in block[56:63]])


SINGLE = {poly_mod([1 if k == i else 0 for k in range(63)]): i for i in range(63)}


def prn(count):
    state = [1] * 8
    out = []
    for _ in range(count):
        out.append(state[0])
        feedback = state[0] ^ state[1] ^ state[2] ^ state[3] ^ state[4] ^ state[6]
        state = state[1:] + [feedback]
    return out


def crc16(octets):
    value = 0xFFFF
    for octet in octets:
        for k in range(7, -1, -1):
            top = ((value >> 15) & 1) ^ ((octet >> k) & 1)
            value = (value << 1) & 0xFFFF
            if top:
                value ^= 0x1021
    return value


def build_cltu(octet_blocks, derand, errors=(), start_error=None, invert=False, tail=True,
               tail_error=None):
    """Channel bits of one CLTU; errors are (codeblock, bit) pairs."""
    info = [bit for block in octet_blocks for bit in octet_bits(block)]
    if derand:
        info = [a ^ b for a, b in zip(info, prn(len(info)))]
    bits = [(START >> (15 - k)) & 1 for k in range(16)]
    if start_error is not None:
        bits[start_error] ^= 1
    for index in range(len(octet_blocks)):
        block = encode(info[56 * index:56 * index + 56])
        for where, bit in errors:
            if where == index:
                block[bit] ^= 1
        bits += block
    if tail:
        bits += octet_bits(TAIL)
        if tail_error is not None:
            bits[tail_error - 64] ^= 1
    if invert:
        bits = [bit ^ 1 for bit in bits]
    return bits


class Channel:
    """Reference decoder of one channel, bit by bit."""

    def __init__(self, chan):
        self.chan = chan
        self.sequence = -1
        self.counts = dict(cltu=0, ok=0, corr=0, rej=0, abandon=0, empty=0)
        self.pieces = []
        self.block_ends = []
        self.search()

    def search(self):
        self.decoding = False
        self.window = 0
        self.filled = 0

    def close(self, cause, last=True):
        if self.piece_blocks:
            status = (len(self.piece_blocks) | self.chan << 8 | self.invert << 10 |
                      (1 << 11 if last else 0) | (cause << 12 if last else 0) | 1 << 15 |
                      self.piece_corr << 16 | (self.piece_index % 16) << 24 |
                      (self.sequence % 16) << 28)
            octets = [octet for block in self.piece_blocks for octet in block]
            self.pieces.append((len(octets), status, crc16(octets), octets))
        elif last:
            self.counts["empty"] += 1

    def end(self, cause):
        if self.decoding:
            self.close(CAUSE[cause])
        self.search()

    def run(self, bits, sec, derand, tol, slots=True, discard_last=False):
        for index, bit in enumerate(bits):
            self.block_ends.append(0)
            if not self.decoding:
                self.window = ((self.window << 1) | bit) & 0xFFFF
                self.filled += 1
                if self.filled >= 16:
                    distance = bin(self.window ^ START).count("1")
                    if distance <= tol or 16 - distance <= tol:
                        self.start(16 - distance <= tol and distance > tol)
                continue
            self.block.append(bit ^ self.invert)
            if len(self.block) == 64:
                self.block_ends[-1] = 1
                if not (discard_last and index == len(bits) - 1):
                    self.finish(sec, derand, slots)
                self.block = []

    def start(self, inverted):
        self.decoding = True
        self.invert = 1 if inverted else 0
        self.sequence += 1
        self.counts["cltu"] += 1
        self.block = []
        self.piece_blocks = []
        self.piece_corr = 0
        self.piece_index = 0
        self.prn = prn(56 * 1200)
        self.prn_used = 0

    def finish(self, sec, derand, slots):
        block = self.block
        value = syndrome(block)
        corrected = False
        if value != 0:
            if sec and value in SINGLE:
                block = block[:]
                block[SINGLE[value]] ^= 1
                corrected = True
            else:
                if block == octet_bits(TAIL):
                    self.end("TAIL")
                else:
                    self.counts["rej"] += 1
                    self.end("REJECT")
                return
        info = block[:56]
        if derand:
            info = [a ^ b for a, b in zip(info, self.prn[self.prn_used:self.prn_used + 56])]
        self.prn_used += 56
        octets = [int("".join(map(str, info[8 * k:8 * k + 8])), 2) for k in range(7)]
        self.counts["ok"] += 1
        self.counts["corr"] += corrected
        full = len(self.piece_blocks) == PIECE_MAX
        if not slots:
            if full:
                self.close(0, last=False)
            self.counts["abandon"] += 1
            self.search()
            return
        if full:
            self.close(0, last=False)
            self.piece_blocks = []
            self.piece_corr = 0
            self.piece_index += 1
        self.piece_blocks.append(octets)
        self.piece_corr += corrected


def idle(count):
    return [(IDLE >> (7 - k % 8)) & 1 for k in range(count)]


def hex_of(bits):
    bits = bits + [0] * (-len(bits) % 4)
    return "".join("%X" % int("".join(map(str, bits[k:k + 4])), 2) for k in range(0, len(bits), 4))


def main():
    rng = random.Random(7)
    channels = [Channel(0), Channel(1)]
    streams = []

    def add(name, chan, bits, sec, derand, tol, slots=True, event=None, resume=False):
        # event: (cause, bits sent before it, cycles after the last pulse,
        # whether it lands in the job of a codeblock that the last bit ended)
        channel = channels[chan]
        channel.block_ends = []
        if event is None:
            channel.run(bits, sec, derand, tol, slots)
        else:
            cause, sent, delay, in_job = event
            channel.run(bits[:sent], sec, derand, tol, slots, discard_last=in_job)
            channel.end(cause)
            if resume:
                channel.run(bits[sent:], sec, derand, tol, slots)
        ends = channel.block_ends + [0] * (len(bits) - len(channel.block_ends))
        streams.append((name, chan, bits, ends, sec, derand, tol, event, resume))

    def blocks(count):
        return [[rng.randrange(256) for _ in range(7)] for _ in range(count)]

    # phase 1, both channels at once: the example of the specification and
    # an inverted CLTU whose start sequence has one error
    example = [[0x18, 0x20, 0x00, 0x0D, 0x00, 0xC0, 0x00], [0x11, 0x22, 0x33, 0x44, 0x55, 0x66, 0x77]]
    add("a", 0, idle(24) + build_cltu(example, True, errors=[(0, 20)]) + idle(16), 1, 1, 0)
    add("b", 1, idle(24) + build_cltu(blocks(3), False, start_error=5, invert=True) + idle(16), 0, 0, 1)
    # phase 2, channel 0: a TED rejection after one codeblock, then an empty CLTU
    add("c", 0, idle(16) + build_cltu(blocks(3), False, errors=[(1, 40)]) + idle(16), 0, 0, 0)
    add("d", 0, idle(16) + build_cltu([], False) + idle(16), 0, 0, 0)
    # phase 3, channel 1: abort after two codeblocks
    e_bits = idle(16) + build_cltu(blocks(3), True, tail=False)
    add("e", 1, e_bits, 1, 1, 0, event=("ABORT", 16 + 16 + 128 + 10, 200, False))
    # phase 4, channel 0: two pieces, corrections in both
    add("f", 0, idle(16) + build_cltu(blocks(147), True, errors=[(3, 2), (145, 60), (146, 63 - 1)]) + idle(16),
        1, 1, 0)
    # phase 5, channel 0: the DMA holds both slots, so the CLTU is abandoned
    add("g", 0, idle(16) + build_cltu(blocks(2), False) + idle(16), 0, 0, 0, slots=False)
    # phase 6, channel 0: slots back, one CLTU with a corrected parity bit
    add("h", 0, idle(16) + build_cltu(blocks(4), False, errors=[(2, 58)]) + idle(16), 1, 0, 0)
    # phase 7: ends in the middle of the end work, and a tail with one error
    block_end = lambda count: 16 + 16 + 64 * count
    add("i", 0, idle(16) + build_cltu(blocks(3), False), 0, 0, 0,
        event=("TRACK_LOSS", block_end(3), 100, True))
    add("j", 1, idle(16) + build_cltu(blocks(2), True), 1, 1, 0,
        event=("SYM_LOSS", block_end(1), 30, True))
    add("k", 0, idle(16) + build_cltu(blocks(3), True), 0, 1, 0,
        event=("COMMIT", block_end(2) + 20, 300, False))
    add("l", 0, idle(16) + build_cltu(blocks(2), False, tail_error=5) + idle(16), 1, 0, 0)
    add("m", 1, idle(16) + build_cltu(blocks(3), False), 0, 0, 0,
        event=("ABORT", block_end(2), 1, True))
    # phase 8: an illegal context state in mid-CLTU, and an illegal job state
    add("n", 0, idle(16) + build_cltu(blocks(3), True), 1, 1, 0,
        event=("UPSET", block_end(2) + 10, 50, False))
    add("o", 1, idle(16) + build_cltu(blocks(3), False), 1, 0, 0,
        event=("JOB_UPSET", block_end(2), 30, True))
    # phase 9, channel 0: symbol lock lost in SEARCH after a 1 bit, then the
    # last 15 bits of the start sequence, which must not complete a window
    start_tail = [(START >> (14 - k)) & 1 for k in range(15)]
    add("p", 0, idle(16) + start_tail + idle(16) + build_cltu(blocks(1), False) + idle(16), 0, 0, 0,
        event=("SYM_LOSS", 16, 5, False), resume=True)
    # phase 10: seq_abort with a falling seq_track in mid-codeblock, then the
    # same with the soft reset bit in the end work of a codeblock
    add("q", 1, idle(16) + build_cltu(blocks(3), True), 1, 1, 0,
        event=("LOCK_LEAVE", block_end(2) + 25, 40, False))
    add("r", 0, idle(16) + build_cltu(blocks(3), False), 0, 0, 0,
        event=("SRST", block_end(2), 1, True))

    lines = ["// CLTU streams and expected pieces of tc_smoke, generated by",
             "// dv/tests/tc_smoke/tc_smoke_cases.py. Do not edit; run the script instead.",
             "streams = %d;" % len(streams)]
    for index, (name, chan, bits, ends, sec, derand, tol, event, resume) in enumerate(streams):
        kind, sent, delay = (0, len(bits), 0) if event is None else (EVENT[event[0]],) + event[1:3]
        lines.append("// stream %s" % name)
        lines.append("stream_chan[%d] = %d; stream_len[%d] = %d; stream_cfg[%d] = 3'b%d%d%d;" %
                     (index, chan, index, len(bits), index, tol, derand, sec))
        lines.append("stream_event[%d] = %d; stream_sent[%d] = %d; stream_delay[%d] = %d; "
                     "stream_resume[%d] = %d;" % (index, kind, index, sent, index, delay, index,
                                                 int(resume)))
        lines.append('stream_hex[%d] = "%s";' % (index, hex_of(bits)))
        lines.append('stream_ends[%d] = "%s";' % (index, hex_of(ends)))
    for channel in channels:
        for bytes_, status, crc, octets in channel.pieces:
            lines.append('expect_piece(%d, %d, 32\'h%08X, 16\'h%04X, "%s");' %
                         (channel.chan, bytes_, status, crc, "".join("%02X" % o for o in octets)))
        counts = channel.counts
        lines.append("expect_counts[%d] = '{%d, %d, %d, %d, %d, %d};" %
                     (channel.chan, counts["cltu"], counts["ok"], counts["corr"], counts["rej"],
                      counts["abandon"], counts["empty"]))
    os.makedirs(os.path.dirname(OUT), exist_ok=True)
    with open(OUT, "w") as out:
        out.write("\n".join(lines) + "\n")
    for channel in channels:
        print(channel.chan, channel.counts, [(p[0], "%08X" % p[1], "%04X" % p[2]) for p in channel.pieces])


if __name__ == "__main__":
    main()
