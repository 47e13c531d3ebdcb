#!/usr/bin/env python3
# =============================================================================
# gen_em_hash_vectors.py : EM bucket hash vectors from the key build text
# =============================================================================
"""Write em_hash_vectors.txt, the EM bucket hashes of a few host and flow keys.

The CRC is a plain bit-serial shift register and the mix follows the
numbered steps of the EM bucket hash section of the key build document. The
round constants are computed here from pi, and the S-box is the PRESENT
table. Run from anywhere; the vectors are written beside this script.
"""

import os
import random

CRC_POLY = (0x04C11DB7, 0x1EDC6F41)
CRC_INIT = 0xFFFFFFFF
SBOX = (0xC, 0x5, 0x6, 0xB, 0x9, 0x0, 0xA, 0xD, 0x3, 0xE, 0xF, 0x8, 0x4, 0x7, 0x1, 0x2)
HOST_BITS = 137
FLOW_BITS = 305
MASK32 = 0xFFFFFFFF


# -----------------------------------------------------------------------------
# Round constants
# -----------------------------------------------------------------------------

def arctan_inverse(x, one):
    """arctan(1/x) scaled by one, by its Taylor series."""
    total = 0
    term = one // x
    n = 1
    sign = 1
    while term:
        total += sign * (term // n)
        term //= x * x
        n += 2
        sign = -sign
    return total


def pi_words(count):
    """First count 32-bit words of the fractional part of pi (Machin)."""
    guard = 64
    one = 1 << (32 * count + guard)
    pi = 16 * arctan_inverse(5, one) - 4 * arctan_inverse(239, one)
    fraction = (pi - 3 * one) >> guard
    return [(fraction >> (32 * (count - 1 - i))) & MASK32 for i in range(count)]


ROUND_KEY = pi_words(16)


# -----------------------------------------------------------------------------
# Hash
# -----------------------------------------------------------------------------

def crc32(poly, value, width):
    crc = CRC_INIT
    for i in range(width - 1, -1, -1):
        feedback = ((crc >> 31) ^ (value >> i)) & 1
        crc = (crc << 1) & MASK32
        if feedback:
            crc ^= poly
    return crc


def mix(function, x):
    for r in range(4):
        x ^= ROUND_KEY[4 * function + r]
        x = sum(SBOX[(x >> (4 * k)) & 0xF] << (4 * k) for k in range(8))
        moved = x & (1 << 31)
        for i in range(31):
            if (x >> i) & 1:
                moved |= 1 << ((8 * i) % 31)
        x = moved
    return x


def host_value(vrf, ipv6, dst):
    return (vrf << 129) | (ipv6 << 128) | dst


def flow_value(vrf, ipv6, src, dst, sport, dport, proto):
    return ((vrf << 297) | (ipv6 << 296) | (src << 168) | (dst << 40) | (sport << 24) |
            (dport << 8) | proto)


# -----------------------------------------------------------------------------
# Keys
# -----------------------------------------------------------------------------

def v4(text):
    a, b, c, d = (int(part) for part in text.split("."))
    return ((a << 24) | (b << 16) | (c << 8) | d) << 96


def main():
    rng = random.Random(20261221)
    hosts = [
        (0, 0, 0),
        (0xFF, 1, (1 << 128) - 1),
        (3, 0, v4("10.1.2.3")),
        (3, 0, v4("10.1.2.4")),
        (17, 0, v4("192.168.7.1")),
        (100, 1, 0x20010DB8000000000000000000000001),
        (250, 1, 0x20010DB8000000000000000000000002),
    ]
    hosts += [(rng.randrange(256), 1, rng.getrandbits(128)) for _ in range(3)]
    flows = [
        (0, 0, 0, 0, 0, 0, 0),
        (0xFF, 1, (1 << 128) - 1, (1 << 128) - 1, 0xFFFF, 0xFFFF, 0xFF),
        (3, 0, v4("10.0.0.1"), v4("10.0.0.2"), 1024, 80, 6),
        (3, 0, v4("10.0.0.1"), v4("10.0.0.2"), 1025, 80, 6),
        (100, 1, 0x20010DB8000000000000000000000001, 0x20010DB8000000000000000000000002,
         53, 40000, 17),
    ]
    flows += [(rng.randrange(256), 1, rng.getrandbits(128), rng.getrandbits(128),
               rng.randrange(1, 65536), rng.randrange(1, 65536), rng.choice((6, 17)))
              for _ in range(3)]

    lines = [
        "# EM bucket hashes, written by gen_em_hash_vectors.py from the EM bucket",
        "# hash section of the key build document (bit-serial CRC, mix with",
        "# round constants computed from pi). Every value is hexadecimal.",
        "# host vrf ipv6 dst crc0 crc1 mix0 mix1",
        "# flow vrf ipv6 src dst sport dport proto crc0 crc1 mix0 mix1",
        "# mix function x mixed",
    ]
    for vrf, ipv6, dst in hosts:
        value = host_value(vrf, ipv6, dst)
        crcs = [crc32(CRC_POLY[c], value, HOST_BITS) for c in range(2)]
        mixed = [mix(c, crcs[c]) for c in range(2)]
        lines.append(f"host {vrf:02x} {ipv6:x} {dst:032x} {crcs[0]:08x} {crcs[1]:08x} "
                     f"{mixed[0]:08x} {mixed[1]:08x}")
    for vrf, ipv6, src, dst, sport, dport, proto in flows:
        value = flow_value(vrf, ipv6, src, dst, sport, dport, proto)
        crcs = [crc32(CRC_POLY[c], value, FLOW_BITS) for c in range(2)]
        mixed = [mix(2 + c, crcs[c]) for c in range(2)]
        lines.append(f"flow {vrf:02x} {ipv6:x} {src:032x} {dst:032x} {sport:04x} {dport:04x} "
                     f"{proto:02x} {crcs[0]:08x} {crcs[1]:08x} {mixed[0]:08x} {mixed[1]:08x}")
    for function in range(4):
        for x in (0, MASK32, 1 << 31, 1):
            lines.append(f"mix {function:x} {x:08x} {mix(function, x):08x}")

    path = os.path.join(os.path.dirname(os.path.abspath(__file__)), "em_hash_vectors.txt")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"round constants {' '.join(f'{k:08X}' for k in ROUND_KEY)}")
    print(f"{len(lines)} lines written to {os.path.basename(path)}")


if __name__ == "__main__":
    main()
