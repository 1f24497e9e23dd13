"""Code sequences: LFSR pairs, Weil codes and the GPS C/A family."""

import numpy as np

INSERT_CHIPS = (0, 1, 1, 0, 1, 0, 0)

# G2 output stages of the C/A codes, PRN 1 to 32
CA_G2_STAGES = [
    (2, 6), (3, 7), (4, 8), (5, 9), (1, 9), (2, 10), (1, 8), (2, 9),
    (3, 10), (2, 3), (3, 4), (5, 6), (6, 7), (7, 8), (8, 9), (9, 10),
    (1, 4), (2, 5), (3, 6), (4, 7), (5, 8), (6, 9), (1, 3), (4, 6),
    (5, 7), (6, 8), (7, 9), (8, 10), (1, 6), (2, 7), (3, 8), (4, 9),
]


def _stage_mask(stages):
    return sum(1 << (s - 1) for s in stages)


def ca_lfsr(prn):
    """The eight LFSR registers of GPS C/A PRN prn (1 to 32), keyed like Job fields."""
    if not 1 <= prn <= 32:
        raise ValueError("PRN must be 1 to 32")
    return {
        "lfsr_a_taps": _stage_mask((3, 10)),
        "lfsr_a_init": 0x3FF,
        "lfsr_a_out": _stage_mask((10,)),
        "lfsr_a_short": 0,
        "lfsr_b_taps": _stage_mask((2, 3, 6, 8, 9, 10)),
        "lfsr_b_init": 0x3FF,
        "lfsr_b_out": _stage_mask(CA_G2_STAGES[prn - 1]),
        "lfsr_b_short": 0,
    }


def _register_chips(count, taps, init, out, short):
    stages = [(init >> i) & 1 for i in range(14)]
    tap_list = [i for i in range(14) if (taps >> i) & 1]
    out_list = [i for i in range(14) if (out >> i) & 1]
    chips = np.zeros(count, dtype=np.uint8)
    since_reload = 0
    for n in range(count):
        bit = 0
        for i in out_list:
            bit ^= stages[i]
        chips[n] = bit
        since_reload += 1
        if short and since_reload == short:
            stages = [(init >> i) & 1 for i in range(14)]
            since_reload = 0
            continue
        feedback = 0
        for i in tap_list:
            feedback ^= stages[i]
        stages = [feedback] + stages[:-1]
    return chips


def lfsr_chips(job):
    count = job.code_len
    a = _register_chips(count, job.lfsr_a_taps, job.lfsr_a_init, job.lfsr_a_out, job.lfsr_a_short)
    b = _register_chips(count, job.lfsr_b_taps, job.lfsr_b_init, job.lfsr_b_out, job.lfsr_b_short)
    return a ^ b


def ca_chips(prn):
    from .job import Job
    return lfsr_chips(Job(code_len=1023, **ca_lfsr(prn)))


def legendre_table(p):
    """T(k) for k below p: 1 when k is a nonzero square modulo p."""
    table = np.zeros(p, dtype=np.uint8)
    k = np.arange(1, p, dtype=np.int64)
    table[(k * k) % p] = 1
    table[0] = 0
    return table


def weil_chips(job):
    p_len = job.weil_prime
    table = legendre_table(p_len)
    k = np.arange(p_len)
    weil = table ^ table[(k + job.weil_index) % p_len]
    n = np.arange(job.code_len, dtype=np.int64)
    pos = job.weil_pos
    if job.weil_mode:
        return weil[(n + pos - 1) % p_len].astype(np.uint8)
    chips = np.empty(job.code_len, dtype=np.uint8)
    before = n < pos - 1
    inserted = (n >= pos - 1) & (n < pos + 6)
    after = n >= pos + 6
    chips[before] = weil[n[before] % p_len]
    chips[inserted] = np.array(INSERT_CHIPS, dtype=np.uint8)[n[inserted] - (pos - 1)]
    chips[after] = weil[(n[after] - 7) % p_len]
    return chips


def job_chips(job, memcode=None):
    """c(n) for n below C as 0/1 values."""
    if job.code_src == 0:
        return lfsr_chips(job)
    if job.code_src == 1:
        return weil_chips(job)
    if memcode is None:
        raise ValueError("a memory-code job needs memcode")
    memcode = np.asarray(memcode, dtype=np.uint8) & 1
    return memcode[: job.code_len].copy()
