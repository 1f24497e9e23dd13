#!/usr/bin/env python3
"""Bit-true code sequences of the code generator, written from the interface specification."""

MASK14 = (1 << 14) - 1
MEMCODE_CHIPS = 4096

# IS-GPS-200 G2 output taps of the C/A code, by PRN
CA_G2_TAPS = {
    1: (2, 6), 2: (3, 7), 3: (4, 8), 4: (5, 9), 5: (1, 9), 6: (2, 10), 7: (1, 8), 8: (2, 9),
    9: (3, 10), 10: (2, 3), 11: (3, 4), 12: (5, 6), 13: (6, 7), 14: (7, 8), 15: (8, 9),
    16: (9, 10), 17: (1, 4), 18: (2, 5), 19: (3, 6), 20: (4, 7), 21: (5, 8), 22: (6, 9),
    23: (1, 3), 24: (4, 6), 25: (5, 7), 26: (6, 8), 27: (7, 9), 28: (8, 10), 29: (1, 6),
    30: (2, 7), 31: (3, 8), 32: (4, 9),
}

# First ten chips in octal, IS-GPS-200 Table 3-Ia
CA_FIRST_CHIPS = {1: 0o1440, 2: 0o1620, 3: 0o1710, 4: 0o1744, 5: 0o1133, 6: 0o1455, 7: 0o1131, 8: 0o1454,
                  9: 0o1626, 10: 0o1504, 19: 0o1633, 31: 0o1625, 32: 0o1712}

INSERT_CHIPS = (0, 1, 1, 0, 1, 0, 0)


def parity(value):
    return bin(value).count("1") & 1


def ca_config(prn):
    """LFSR job fields of GPS C/A PRN prn."""
    s1, s2 = CA_G2_TAPS[prn]
    return {
        "a": (0x204, 0x3FF, 0x200, 0),
        "b": (0x3A6, 0x3FF, (1 << (s1 - 1)) | (1 << (s2 - 1)), 0),
        "code_len": 1023,
    }


def lfsr_code(cfg_a, cfg_b, code_len):
    """Chips c(0) .. c(C-1) of the LFSR pair."""
    regs = []
    for taps, init, out, short in (cfg_a, cfg_b):
        regs.append({"taps": taps & MASK14, "init": init & MASK14, "out": out & MASK14,
                     "short": short & MASK14, "state": init & MASK14, "count": 0})
    chips = []
    for n in range(code_len):
        chips.append(parity(regs[0]["state"] & regs[0]["out"]) ^ parity(regs[1]["state"] & regs[1]["out"]))
        for reg in regs:
            reg["count"] += 1
            if n == code_len - 1 or (reg["short"] != 0 and reg["count"] == reg["short"]):
                reg["state"] = reg["init"]
                reg["count"] = 0
            else:
                feedback = parity(reg["state"] & reg["taps"])
                reg["state"] = ((reg["state"] << 1) | feedback) & MASK14
    return chips


def residue_table(prime):
    """T(k) for k below prime, from the squares of 1 .. prime-1."""
    table = [0] * prime
    for b in range(1, prime):
        table[b * b % prime] = 1
    return table


def weil_code(prime, index, pos, truncate, code_len):
    table = residue_table(prime)

    def weil(k):
        k %= prime
        return table[k] ^ table[(k + index) % prime]

    chips = []
    for n in range(code_len):
        if truncate:
            chips.append(weil(n + pos - 1))
        elif n < pos - 1:
            chips.append(weil(n))
        elif n <= pos + 5:
            chips.append(INSERT_CHIPS[n - (pos - 1)])
        else:
            chips.append(weil(n - 7))
    return chips


def quarter(chips, subcarrier, m):
    """Quarter m of the replica as a bit, 1 for -1."""
    pattern = {0: (0, 0, 0, 0), 1: (0, 0, 1, 1), 2: (0, 1, 1, 0)}[subcarrier]
    return chips[(m // 4) % len(chips)] ^ pattern[m % 4]


def self_check():
    for prn, octal in CA_FIRST_CHIPS.items():
        cfg = ca_config(prn)
        chips = lfsr_code(cfg["a"], cfg["b"], cfg["code_len"])
        first = int("".join(str(c) for c in chips[:10]), 2)
        assert first == octal, f"PRN {prn}: first chips {first:o}, expected {octal:o}"
    assert residue_table(7) == [0, 1, 1, 0, 1, 0, 0]


if __name__ == "__main__":
    self_check()
    print("reference self-check passed")
