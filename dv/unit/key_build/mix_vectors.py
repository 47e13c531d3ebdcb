#!/usr/bin/env python3
# =============================================================================
# mix_vectors.py : known values of the EM bucket mix and hashes
# =============================================================================
"""Prints the mix and key vectors that tb_key_build.sv checks in its mix case,
as SystemVerilog initializers. The CRC and the mix are computed here from the
text of Key Build section 7.2, without the RTL or the testbench model."""

CRC_POLY_H0 = 0x04C11DB7
CRC_POLY_H1 = 0x1EDC6F41
CRC_INIT = 0xFFFFFFFF

SBOX = [int(c, 16) for c in "C56B90AD3EF84712"]
ROUND_KEY = [int(w, 16) for w in """
    243F6A88 85A308D3 13198A2E 03707344 A4093822 299F31D0 082EFA98 EC4E6C89
    452821E6 38D01377 BE5466CF 34E90C6C C0AC29B7 C97C50DD 3F84D5B5 B5470917
    """.split()]


def crc32(poly, bits):
    crc = CRC_INIT
    for bit in bits:
        feedback = (crc >> 31) ^ bit
        crc = (crc << 1) & 0xFFFFFFFF
        if feedback:
            crc ^= poly
    return crc


def mix(func, x):
    for r in range(4):
        x ^= ROUND_KEY[4 * func + r]
        x = sum(SBOX[(x >> (4 * k)) & 0xF] << (4 * k) for k in range(8))
        moved = x & 0x80000000
        for i in range(31):
            moved |= ((x >> i) & 1) << ((8 * i) % 31)
        x = moved
    return x


def bits_of(value, width):
    return [(value >> i) & 1 for i in range(width - 1, -1, -1)]


def ipv4(text):
    return int.from_bytes(bytes(int(part) for part in text.split(".")), "big") << 96


def ipv6(text):
    import ipaddress
    return int(ipaddress.IPv6Address(text))


def pi_words(count):
    """Words of the fractional part of pi by Machin's formula."""
    bits = 32 * count + 64
    one = 1 << bits

    def arctan_inv(x):
        total = term = one // x
        n = 1
        while term:
            term //= x * x
            total += (-1) ** n * (term // (2 * n + 1))
            n += 1
        return total

    fraction = 4 * (4 * arctan_inv(5) - arctan_inv(239)) - (3 << bits)
    return [(fraction >> (bits - 32 * (k + 1))) & 0xFFFFFFFF for k in range(count)]


# round keys as written in the specification, checked against pi
assert ROUND_KEY == pi_words(16)
assert sorted(SBOX) == list(range(16))

# CRC-32/MPEG-2 (this CRC with CRC_POLY_H0) has the catalogued check value
# 0376E6E7 over the ASCII digits 1 to 9.
assert crc32(CRC_POLY_H0, [b for c in b"123456789" for b in bits_of(c, 8)]) == 0x0376E6E7

MIX_INPUTS = [0x00000000, 0xFFFFFFFF, 0x00000001, 0x80000000, 0x12345678, 0xDEADBEEF]

# vrf, ipv6, src, dst, sport, dport, proto
KEYS = [
    (0x00, 0, ipv4("192.168.1.10"), ipv4("10.0.0.1"), 12345, 80, 6),
    (0x00, 0, ipv4("192.168.1.11"), ipv4("10.0.0.2"), 12345, 80, 6),
    (0x11, 1, ipv6("fe80::1"), ipv6("2001:db8::1"), 443, 51000, 17),
    (0xFF, 0, 0, 0, 0, 0, 0),
    (0x80, 1, ipv6("2001:db8:1::20"), ipv6("2001:db8:ffff::3"), 53, 53, 17),
]


def main():
    print("// mix vectors: function, input, mixed word")
    for func in range(4):
        for x in MIX_INPUTS:
            print(f"'{{{func}, 32'h{x:08X}, 32'h{mix(func, x):08X}}},")

    print("// key vectors: vrf, ipv6, src, dst, sport, dport, proto, hashes")
    for vrf, v6, src, dst, sport, dport, proto in KEYS:
        host = bits_of(vrf, 8) + bits_of(v6, 1) + bits_of(dst, 128)
        flow = host[:9] + bits_of(src, 128) + bits_of(dst, 128) + bits_of(sport, 16) \
            + bits_of(dport, 16) + bits_of(proto, 8)
        hashes = [mix(0, crc32(CRC_POLY_H0, host)), mix(1, crc32(CRC_POLY_H1, host)),
                  mix(2, crc32(CRC_POLY_H0, flow)), mix(3, crc32(CRC_POLY_H1, flow))]
        print(f"'{{8'h{vrf:02X}, 1'b{v6}, 128'h{src:032X}, 128'h{dst:032X}, "
              f"16'd{sport}, 16'd{dport}, 8'd{proto}, "
              + ", ".join(f"16'h{h & 0xFFFF:04X}" for h in hashes) + "},")


if __name__ == "__main__":
    main()
