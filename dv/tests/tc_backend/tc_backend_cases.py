#!/usr/bin/env python3
"""Writes the CLTU streams and expected records of the tc_backend test.

The encoder follows the telecommand specification and the interface
document's record layout, and shares nothing with the RTL. Run from the
repository root: python3 dv/tests/tc_backend/tc_backend_cases.py
"""

import random

OUT = "dv/tests/cases/tc_backend/tc_backend_cases.svh"
START = 0xEB90
TAIL = [0xC5] * 7 + [0x79]
PIECE_MAX = 146
IDLE = [0x55, 0x55]
G_LOW = 0x45  # x^6 + x^2 + 1, the low bits of g(x) = x^7 + x^6 + x^2 + 1


def octet_bits(octets):
    return [(octet >> (7 - k)) & 1 for octet in octets for k in range(8)]


def bits_octets(bits):
    return [sum(bit << (7 - k) for k, bit in enumerate(bits[i:i + 8])) for i in range(0, len(bits), 8)]


def remainder(bits):
    value = 0
    for bit in bits:
        top = (value >> 6) & 1
        value = ((value << 1) & 0x7F) | bit
        if top:
            value ^= G_LOW
    return value


def encode(info_bits):
    check = remainder(info_bits + [0] * 7)
    return info_bits + [((check >> (6 - k)) & 1) ^ 1 for k in range(7)] + [0]


def prn(count):
    state = [1] * 8
    out = []
    for _ in range(count):
        out.append(state[0])
        feedback = state[0] ^ state[1] ^ state[2] ^ state[3] ^ state[4] ^ state[6]
        state = state[1:] + [feedback]
    return out


def crc16(octets):
    crc = 0xFFFF
    for octet in octets:
        crc ^= octet << 8
        for _ in range(8):
            crc = ((crc << 1) ^ 0x1021) & 0xFFFF if crc & 0x8000 else (crc << 1) & 0xFFFF
    return crc


def cltu(info_octets, derand, errors=(), invert=False):
    """Bits of one CLTU with idle before and after, the mask of codeblock
    ends, and the information octets as the decoder delivers them."""
    blocks = len(info_octets) // 7
    scramble = prn(56 * blocks) if derand else [0] * (56 * blocks)
    body = []
    for b in range(blocks):
        info = octet_bits(info_octets[7 * b:7 * b + 7])
        info = [bit ^ scramble[56 * b + k] for k, bit in enumerate(info)]
        block = encode(info)
        for position in errors:
            if position // 64 == b:
                block[position % 64] ^= 1
        body += block
    body += octet_bits(TAIL)
    start = octet_bits([START >> 8, START & 0xFF])
    coded = [bit ^ int(invert) for bit in start + body]
    bits = octet_bits(IDLE) + coded + octet_bits(IDLE)
    ends = [0] * len(bits)
    first = 8 * len(IDLE) + 16
    for b in range(blocks + 1):
        ends[first + 64 * b + 63] = 1
    return bits, ends


def status(blocks, chan, last, cause, corrected, piece, number, invert=False):
    return (blocks | chan << 8 | int(invert) << 10 | int(last) << 11 | cause << 12 | 1 << 15
            | corrected << 16 | (piece % 16) << 24 | (number % 16) << 28)


def hex_of(bits):
    bits = bits + [0] * (-len(bits) % 4)
    return "".join("%X" % sum(bit << (3 - k) for k, bit in enumerate(bits[i:i + 4]))
                   for i in range(0, len(bits), 4))


def check_example():
    info = [0x18, 0x20, 0x00, 0x0D, 0x00, 0xC0, 0x00, 0x11, 0x22, 0x33, 0x44, 0x55, 0x66, 0x77]
    bits, _ = cltu(info, True)
    body = bits_octets(bits[32:32 + 128])
    assert body == [0xE7, 0x19, 0x9E, 0x57, 0x68, 0x29, 0x06, 0xB2,
                    0xE4, 0x4E, 0xBA, 0x6B, 0xF4, 0x57, 0x29, 0x3A], body
    assert bits_octets(prn(136)) == [0xFF, 0x39, 0x9E, 0x5A, 0x68, 0xE9, 0x06, 0xF5, 0x6C, 0x89,
                                     0x2F, 0xA1, 0x31, 0x5E, 0x08, 0xC0, 0x52]
    assert crc16(info) == 0x0FB4


def near_start(bits):
    for i in range(len(bits) - 15):
        window = sum(bit << (15 - k) for k, bit in enumerate(bits[i:i + 16]))
        if min(bin(window ^ START).count("1"), bin(window ^ 0x146F).count("1")) <= 1:
            return True
    return False


def main():
    check_example()
    rng = random.Random(41)
    streams = []
    pieces = []

    # A: the specification's example on channel 0, b20 of codeblock 0 in error
    example = [0x18, 0x20, 0x00, 0x0D, 0x00, 0xC0, 0x00, 0x11, 0x22, 0x33, 0x44, 0x55, 0x66, 0x77]
    streams.append(("A", 0, 0b011) + cltu(example, True, errors=[20]))
    pieces.append((0, example, status(2, 0, True, 1, 1, 0, 0)))

    # B: three codeblocks on channel 1, error detection only
    info = [rng.randrange(256) for _ in range(21)]
    streams.append(("B", 1, 0b000) + cltu(info, False))
    pieces.append((1, info, status(3, 1, True, 1, 0, 0, 0)))

    # C: 147 codeblocks on channel 0, two pieces
    info = [rng.randrange(256) for _ in range(7 * 147)]
    streams.append(("C", 0, 0b011) + cltu(info, True))
    pieces.append((0, info[:7 * PIECE_MAX], status(PIECE_MAX, 0, False, 0, 0, 0, 1)))
    pieces.append((0, info[7 * PIECE_MAX:], status(1, 0, True, 1, 0, 1, 1)))

    # D: abandoned at its first codeblock. The search starts again on a
    # window that can still hold bits of that codeblock, so no window from
    # the codeblock on may come near a start sequence.
    while True:
        info = [rng.randrange(256) for _ in range(7)]
        bits, ends = cltu(info, False)
        if not near_start(bits[8 * len(IDLE) + 16:]):
            break
    streams.append(("D", 0, 0b000, bits, ends))

    # E: two codeblocks on channel 0 after the ring is freed
    info = [rng.randrange(256) for _ in range(14)]
    streams.append(("E", 0, 0b000) + cltu(info, False))
    pieces.append((0, info, status(2, 0, True, 1, 0, 0, 3)))

    # F: inverted polarity on channel 1, with the start tolerance
    info = [rng.randrange(256) for _ in range(14)]
    streams.append(("F", 1, 0b100) + cltu(info, False, invert=True))
    pieces.append((1, info, status(2, 1, True, 1, 0, 0, 1, invert=True)))

    counts = {0: [4, 152, 1, 0, 1, 0], 1: [2, 5, 0, 0, 0, 0]}

    with open(OUT, "w") as handle:
        handle.write("// CLTU streams and expected records of tc_backend, generated by\n")
        handle.write("// dv/tests/tc_backend/tc_backend_cases.py. Do not edit; run the script instead.\n")
        handle.write("streams = %d;\n" % len(streams))
        for index, (name, chan, cfg, bits, ends) in enumerate(streams):
            handle.write("// stream %s\n" % name)
            handle.write("stream_chan[%d] = %d; stream_len[%d] = %d; stream_cfg[%d] = 3'b%s;\n"
                         % (index, chan, index, len(bits), index, format(cfg, "03b")))
            handle.write('stream_hex[%d] = "%s";\n' % (index, hex_of(bits)))
            handle.write('stream_ends[%d] = "%s";\n' % (index, hex_of(ends)))
        for chan, octets, word in pieces:
            handle.write('expect_piece(%d, %d, 32\'h%08X, "%s");\n'
                         % (chan, len(octets), word, "".join("%02X" % octet for octet in octets)))
        for chan in (0, 1):
            handle.write("expect_counts[%d] = '{%s};\n" % (chan, ", ".join(str(n) for n in counts[chan])))


if __name__ == "__main__":
    main()
