#!/usr/bin/env python3
# FP32 library test vectors

import argparse
import os
import random
import sys

import numpy as np
import softfloatpy as sf

QNAN = 0x7FC00000
POS_INF = 0x7F800000
FP_MAX = 0x7F7FFFFF
MAG_MASK = 0x7FFFFFFF
SIGN_BIT = 0x80000000

RCP_TABLE_BITS = 7
SLAB_WIDEN_ULPS = 4

ROUND_MODES = {
    0: sf.RoundingMode.NEAR_EVEN,
    1: sf.RoundingMode.MIN_MAG,
    2: sf.RoundingMode.MIN,
    3: sf.RoundingMode.MAX,
}
MODE_NAMES = {0: "rne", 1: "rtz", 2: "rdn", 3: "rup"}

SPECIALS = [
    0x00000000, 0x80000000,  # zeros
    0x7F800000, 0xFF800000,  # infinities
    0x7FC00000, 0xFFC00000, 0x7F800001, 0x7FFFFFFF, 0xFFA00000,  # NaNs
    0x00000001, 0x80000001, 0x007FFFFF, 0x807FFFFF,  # smallest and largest denormal
    0x00000002, 0x00400000, 0x00000003,
    0x00800000, 0x80800000, 0x00800001,  # smallest normals
    0x7F7FFFFF, 0xFF7FFFFF, 0x7F7FFFFE,  # largest finite
    0x3F800000, 0xBF800000, 0x3F800001, 0x3FFFFFFF, 0x40000000,
    0x3F000000, 0x34000000, 0x33800000, 0x33000000, 0x7F000000,
    0x01000000, 0x00FFFFFF, 0x3E800000, 0x3FC00000,
]


def f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def bits_of(value):
    return int.from_bytes(value.to_bytes(), "big")


def is_nan(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x007FFFFF) != 0


def is_inf(bits):
    return (bits & MAG_MASK) == POS_INF


def canon(bits):
    return QNAN if is_nan(bits) else bits


def make(sign, exp, man):
    return (sign << 31) | (exp << 23) | man


def ordered(bits):
    mag = bits & MAG_MASK
    return -mag if bits & SIGN_BIT else mag


def progress(msg):
    print(f"gen_fp_vectors: {msg}", flush=True)


# Reference operations


def ref_add(a, b, mode):
    sf.set_rounding_mode(ROUND_MODES[mode])
    result = bits_of(sf.f32_add(f32(a), f32(b)))
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    return canon(result)


def ref_mul(a, b):
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    return canon(bits_of(sf.f32_mul(f32(a), f32(b))))


def is_tie(a, b, op):
    """True where RNE and round-half-away differ, which happens only on ties."""
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    even = bits_of(op(f32(a), f32(b)))
    sf.set_rounding_mode(sf.RoundingMode.NEAR_MAX_MAG)
    away = bits_of(op(f32(a), f32(b)))
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    return even != away


def result_stats(rows, op):
    """Counts of the interesting result classes, for the progress report."""
    stats = {"denormal": 0, "overflow": 0, "zero": 0, "tie": 0}
    for a, b, y in rows:
        finite_in = not (is_nan(a) or is_nan(b) or is_inf(a) or is_inf(b))
        if finite_in and (y & 0x7F800000) == 0 and (y & 0x7FFFFF):
            stats["denormal"] += 1
        if finite_in and is_inf(y):
            stats["overflow"] += 1
        if finite_in and (y & MAG_MASK) == 0 and (a & MAG_MASK) and (b & MAG_MASK):
            stats["zero"] += 1
        if finite_in and is_tie(a, b, op):
            stats["tie"] += 1
    return ", ".join(f"{key} {value}" for key, value in stats.items())


def ref_div_one(a):
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    return canon(bits_of(sf.f32_div(f32(0x3F800000), f32(a))))


def ref_fix(a, bits):
    if is_nan(a):
        return 0
    width = min(bits, 4)
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    scale = f32(make(0, 127 + width, 0))
    scaled = sf.f32_mul(f32(a), scale)
    value = sf.f32_to_i32(scaled, sf.RoundingMode.MIN, False).to_int()
    return max(0, min(value, (1 << width) - 1))


def ref_widen_nextafter(a, down):
    """Step SLAB_WIDEN_ULPS times with nextafter; zero results become +0."""
    if is_nan(a) or is_inf(a):
        return a
    value = np.array([a], dtype=np.uint32).view(np.float32)
    target = np.float32(-np.inf) if down else np.float32(np.inf)
    with np.errstate(over="ignore"):
        for _ in range(SLAB_WIDEN_ULPS):
            value = np.nextafter(value, target)
    result = int(value.view(np.uint32)[0])
    return 0 if (result & MAG_MASK) == 0 else result


def model_widen(a, down):
    """Ordered-integer model of the widening step."""
    if is_nan(a) or is_inf(a):
        return a
    moved = ordered(a) + (-SLAB_WIDEN_ULPS if down else SLAB_WIDEN_ULPS)
    mag = min(abs(moved), POS_INF)
    return (SIGN_BIT if moved < 0 else 0) | mag


# Reciprocal model


def rcp_table_entry(index):
    divisor = 257 + 2 * index
    return (2**25 + divisor) // (2 * divisor)


RCP_TABLE = [rcp_table_entry(i) for i in range(1 << RCP_TABLE_BITS)]
# Ranges of d = e - 2^32 for each step and the width of y, as the hardware holds them
RCP_D_RANGES = [(-(1 << 24), 1 << 24), (0, 1 << 16)]
RCP_Y_W = 32


def rcp_newton(m):
    """Two Newton-Raphson steps on significand m; returns y2 (value y2 / 2^32)."""
    y = RCP_TABLE[(m >> 16) & 0x7F] << 16
    for low, high in RCP_D_RANGES:
        p = (m * y) >> 23
        e = 2**33 - p
        assert low <= e - 2**32 < high, "reciprocal error term out of range"
        y = (y * e) >> 32
        assert y < 2**RCP_Y_W, "reciprocal estimate out of range"
    return y


def round_rne(sign, num, scale):
    """Round num * 2^scale (num > 0) to binary32 with RNE; returns (bits, overflow)."""
    lead = num.bit_length() - 1 + scale
    lsb = max(lead, -126) - 23
    shift = lsb - scale
    if shift > 0:
        quot = num >> shift
        rem = num - (quot << shift)
        half = 1 << (shift - 1)
        if rem > half or (rem == half and quot & 1):
            quot += 1
    else:
        quot = num << -shift
    if quot >> 24:
        quot >>= 1
        lsb += 1
    if quot >> 23:
        biased = lsb + 23 + 127
        if biased >= 255:
            return (sign << 31) | POS_INF, 1
        return (sign << 31) | (biased << 23) | (quot & 0x7FFFFF), 0
    return (sign << 31) | quot, 0


def model_rcp(a):
    sign = a >> 31
    exp = (a >> 23) & 0xFF
    man = a & 0x7FFFFF
    if is_nan(a):
        return QNAN, 0
    if exp == 0 and man == 0:
        return (sign << 31) | POS_INF, 0
    if exp == 0xFF:
        return sign << 31, 0

    # normalize
    if exp == 0:
        m, e_unb = man, -126
        while m < (1 << 23):
            m <<= 1
            e_unb -= 1
    else:
        m, e_unb = man | (1 << 23), exp - 127

    y2 = rcp_newton(m)
    return round_rne(sign, y2, -32 - e_unb)


# Operand distributions


def rand_sign(rng):
    return rng.getrandbits(1)


def rand_normal(rng, lo=1, hi=254):
    return make(rand_sign(rng), rng.randint(lo, hi), rng.getrandbits(23))


def rand_denormal_heavy(rng):
    pick = rng.random()
    if pick < 0.45:
        man = rng.getrandbits(rng.randint(1, 23))
        return make(rand_sign(rng), 0, man)
    if pick < 0.75:
        return make(rand_sign(rng), rng.randint(1, 4), rng.getrandbits(23))
    return rand_normal(rng)


def rand_sparse(rng):
    """Significand with few set bits, to make exact results and ties."""
    man = 0
    for _ in range(rng.randint(0, 3)):
        man |= 1 << rng.randint(0, 22)
    return make(rand_sign(rng), rng.randint(1, 254), man)


def close_pair(rng, max_gap):
    a = rand_normal(rng, 2, 253)
    exp_a = (a >> 23) & 0xFF
    exp_b = min(254, max(1, exp_a + rng.randint(-max_gap, max_gap)))
    b = make(rand_sign(rng), exp_b, rng.getrandbits(23))
    return a, b


def cancel_pair(rng):
    a = rand_normal(rng, 1, 254)
    delta = rng.choice([0, 1, 2, 3, 17, rng.getrandbits(8), rng.getrandbits(16)])
    mag = (a & MAG_MASK) + rng.choice([-1, 1]) * delta
    mag = max(0, min(mag, FP_MAX))
    return a, (a & SIGN_BIT) ^ SIGN_BIT | mag


def add_random_pairs(rng, count):
    pairs = []
    for n in range(count):
        kind = n % 6
        if kind == 0:
            pairs.append((rng.getrandbits(32), rng.getrandbits(32)))
        elif kind == 1:
            pairs.append(close_pair(rng, 3))
        elif kind == 2:
            pairs.append(close_pair(rng, 30))
        elif kind == 3:
            pairs.append((rand_denormal_heavy(rng), rand_denormal_heavy(rng)))
        elif kind == 4:
            pairs.append(cancel_pair(rng))
        else:
            pairs.append((rand_sparse(rng), rand_sparse(rng)))
    return pairs


def add_directed_pairs(rng):
    pairs = [(a, b) for a in SPECIALS for b in SPECIALS]

    # exact ties at the rounding position
    for _ in range(400):
        a = rand_normal(rng, 30, 220)
        exp_a = (a >> 23) & 0xFF
        sign_b = rng.choice([a >> 31, (a >> 31) ^ 1])
        pairs.append((a, make(sign_b, exp_a - 24, 0)))
        pairs.append((a, make(sign_b, exp_a - 24, 1 << rng.randint(0, 22))))
        pairs.append((a, make(sign_b, exp_a - 25, 0)))

    # overflow
    for a in (FP_MAX, 0x7F7FFFFE, 0x7F000000, 0x7F7FFFF0):
        for b in (FP_MAX, 0x73000000, 0x73800000, 0x72800000, 0x7F000000, 0x73000001):
            pairs.append((a, b))
            pairs.append((a | SIGN_BIT, b | SIGN_BIT))

    # denormal sums and differences
    for _ in range(300):
        a = make(rand_sign(rng), 0, rng.getrandbits(23))
        b = make(rand_sign(rng), rng.randint(0, 1), rng.getrandbits(23))
        pairs.append((a, b))
    pairs.append((0x007FFFFF, 0x00000001))
    pairs.append((0x00800000, 0x80000001))

    # massive cancellation
    for _ in range(300):
        pairs.append(cancel_pair(rng))
    for a in (0x3F800000, 0x00800000, 0x7F7FFFFF, 0x00000001, 0x4B000000):
        for delta in (0, 1, 2):
            pairs.append((a, SIGN_BIT | (a + delta)))
            pairs.append((a + delta, SIGN_BIT | a))
    return pairs


def mul_random_pairs(rng, count):
    pairs = []
    for n in range(count):
        kind = n % 6
        if kind == 0:
            pairs.append((rng.getrandbits(32), rng.getrandbits(32)))
        elif kind == 1:
            pairs.append((rand_normal(rng, 64, 190), rand_normal(rng, 64, 190)))
        elif kind == 2:
            # exponent sums near the denormal range
            exp_a = rng.randint(1, 126)
            exp_b = min(254, max(1, 127 - exp_a + rng.randint(-30, 8)))
            pairs.append((make(rand_sign(rng), exp_a, rng.getrandbits(23)),
                          make(rand_sign(rng), exp_b, rng.getrandbits(23))))
        elif kind == 3:
            pairs.append((rand_denormal_heavy(rng), rand_normal(rng, 100, 254)))
        elif kind == 4:
            # exponent sums near overflow
            exp_a = rng.randint(128, 254)
            exp_b = min(254, max(1, 254 + 127 - exp_a + rng.randint(-4, 2)))
            pairs.append((make(rand_sign(rng), exp_a, rng.getrandbits(23)),
                          make(rand_sign(rng), exp_b, rng.getrandbits(23))))
        else:
            pairs.append((rand_sparse(rng), rand_sparse(rng)))
    return pairs


def mul_tail_pairs(rng, per_shift=4, max_tries=200):
    """Products that are a tie at the denormal rounding point plus a tail shifted out entirely.

    For a right shift r of the 48-bit product the wanted residue modulo 2^(25+r) is
    2^(23+r) + t with 0 < t < 2^r. An odd significand of a is inverted modulo that power
    of two, so the significand of b that gives each t is found directly.
    """
    pairs = []
    for shift in list(range(1, 23)) + [24]:
        modulus = 1 << (25 + shift)
        mask = np.uint64(modulus - 1)
        found = 0
        for _ in range(max_tries):
            sig_a = (1 << 23) | rng.getrandbits(23) | 1
            inverse = pow(sig_a, -1, modulus)
            base = np.uint64(inverse * (1 << (23 + shift)) % modulus)
            tails = np.arange(1, min(1 << shift, 1 << 20), dtype=np.uint64)
            # inverse * t modulo 2^(25+r), split so that the wrap at 2^64 stays harmless
            high = ((np.uint64(inverse >> 25) * tails) & mask) * np.uint64(1 << 25)
            low = np.uint64(inverse & ((1 << 25) - 1)) * tails
            sig_b = (base + ((high + low) & mask)) & mask
            hits = np.nonzero((sig_b >= np.uint64(1 << 23)) & (sig_b < np.uint64(1 << 24)))[0]
            for index in hits[: per_shift - found]:
                exp_a = rng.randint(1, 126 - shift)
                exp_b = 127 - shift - exp_a
                pairs.append((make(rand_sign(rng), exp_a, sig_a & 0x7FFFFF),
                              make(rand_sign(rng), exp_b, int(sig_b[index]) & 0x7FFFFF)))
                found += 1
            if found >= per_shift:
                break
    return pairs


def mul_directed_pairs(rng):
    pairs = [(a, b) for a in SPECIALS for b in SPECIALS]

    # exact ties: 1.5 times (1 + odd ulps)
    for _ in range(400):
        exp_a = rng.randint(60, 190)
        a = make(rand_sign(rng), exp_a, 0x400000)
        b = make(rand_sign(rng), rng.randint(60, 190), rng.getrandbits(22) << 1 | 1)
        pairs.append((a, b))

    # ties and underflow in the denormal range
    for k in range(1, 40):
        for scale in (0x3F000000, 0x3E800000, 0x3F400000, 0x3F000001, 0x3EFFFFFF):
            pairs.append((make(0, 0, k), scale))
            pairs.append((make(1, 0, k), scale))
    for _ in range(300):
        a = make(rand_sign(rng), 0, rng.getrandbits(23))
        b = make(0, rng.randint(96, 127), rng.getrandbits(23))
        pairs.append((a, b))

    # denormal times large normal
    for _ in range(300):
        a = make(rand_sign(rng), 0, rng.getrandbits(rng.randint(1, 23)))
        b = make(rand_sign(rng), rng.randint(150, 254), rng.getrandbits(23))
        pairs.append((a, b))

    pairs += mul_tail_pairs(rng)

    # overflow
    for a in (FP_MAX, 0x7F000000, 0x7F7FFFFE, 0x5F800000, 0x5F7FFFFF):
        for b in (0x40000000, 0x3F800001, 0x3F800000, 0x3FFFFFFF, 0x5F800000, 0x5F7FFFFF):
            pairs.append((a, b))
            pairs.append((a | SIGN_BIT, b))
    return pairs


def rcp_operands(rng, count):
    operands = list(SPECIALS)

    # table segment boundaries
    for index in range(1 << RCP_TABLE_BITS):
        base = (1 << 23) | (index << 16)
        for offset in (0, 1, 0x7FFF, 0x8000, 0xFFFF):
            operands.append(make(rand_sign(rng), 127, (base + offset) & 0x7FFFFF))

    # powers of two and exponent extremes
    for exp in range(0, 255):
        operands.append(make(0, exp, 0))
        operands.append(make(1, exp, 0x7FFFFF))
    for exp in (0, 1, 2, 252, 253, 254):
        for _ in range(60):
            operands.append(make(rand_sign(rng), exp, rng.getrandbits(23)))
    for shift in range(23):
        operands.append(make(0, 0, 1 << shift))
        operands.append(make(1, 0, (1 << (shift + 1)) - 1))

    for n in range(count):
        kind = n % 3
        if kind == 0:
            operands.append(rng.getrandbits(32))
        elif kind == 1:
            operands.append(rand_normal(rng))
        else:
            operands.append(rand_denormal_heavy(rng))
    return operands


def fix_cases(rng, count):
    cases = []
    for a in SPECIALS:
        for bits in range(8):
            cases.append((a, bits))

    # boundaries k / 2^bits and their neighbours
    for bits in range(8):
        width = min(bits, 4)
        for k in range(1 << width):
            if k == 0:
                continue
            point = int(np.float32(k / (1 << width)).view(np.uint32))
            for delta in (-1, 0, 1):
                cases.append((point + delta, bits))
    for bits in range(8):
        for a in (0x3F7FFFFF, 0x3F800000, 0x3F800001, 0xBF800000, 0x3D7FFFFF, 0x3D800000):
            cases.append((a, bits))

    for n in range(count):
        bits = rng.choice([2, 3, 4, 2, 3, 4, 0, 1, 5, 6, 7])
        kind = n % 4
        if kind == 0:
            a = rng.getrandbits(32)
        elif kind == 1:
            a = int(np.float32(rng.random()).view(np.uint32))
        elif kind == 2:
            a = make(rand_sign(rng), rng.randint(118, 127), rng.getrandbits(23))
        else:
            a = rand_denormal_heavy(rng)
        cases.append((a, bits))
    return cases


def widen_cases(rng, count):
    cases = []
    near = []
    for mag in range(0, 10):
        near.append(mag)
        near.append(SIGN_BIT | mag)
    for mag in range(FP_MAX - 6, POS_INF + 1):
        near.append(mag)
        near.append(SIGN_BIT | mag)
    for a in SPECIALS + near:
        cases.append((a, 0))
        cases.append((a, 1))
    for n in range(count):
        kind = n % 3
        if kind == 0:
            a = rng.getrandbits(32)
        elif kind == 1:
            a = make(rand_sign(rng), 0, rng.getrandbits(rng.randint(1, 5)))
        else:
            a = rand_normal(rng)
        cases.append((a, rng.getrandbits(1)))
    return cases


# Writers


def write_lines(path, rows, fmt, seed):
    """Write the rows in a fixed shuffled order so that every kind of vector meets every other."""
    rows = list(rows)
    random.Random(seed).shuffle(rows)
    with open(path, "w", encoding="ascii") as handle:
        for row in rows:
            handle.write(fmt.format(*row) + "\n")


def gen_add(out_dir, count):
    rows = []
    for mode in range(4):
        rng = random.Random(1000 + mode)
        pairs = add_directed_pairs(rng) + add_random_pairs(rng, count)
        mode_rows = [(a, b, ref_add(a, b, mode)) for a, b in pairs]
        rows += [(a, b, mode, y) for a, b, y in mode_rows]
        progress(f"add {MODE_NAMES[mode]}: {len(pairs)} vectors ({count} random), results: "
                 + result_stats(mode_rows, sf.f32_add))
    write_lines(os.path.join(out_dir, "add.hex"), rows, "{:08x} {:08x} {:x} {:08x}", 1100)
    return len(rows)


def gen_mul(out_dir, count):
    rng = random.Random(2000)
    pairs = mul_directed_pairs(rng) + mul_random_pairs(rng, count)
    rows = [(a, b, ref_mul(a, b)) for a, b in pairs]
    write_lines(os.path.join(out_dir, "mul.hex"), rows, "{:08x} {:08x} {:08x}", 2100)
    progress(f"mul: {len(rows)} vectors ({count} random), results: "
             + result_stats(rows, sf.f32_mul))
    return len(rows)


def rcp_error_ulps(result, reference):
    if result == reference:
        return 0
    if is_nan(result) or is_nan(reference) or (result ^ reference) & SIGN_BIT:
        if (result | reference) & MAG_MASK == 0:
            return 0
        return None
    return abs(ordered(result) - ordered(reference))


def gen_rcp(out_dir, count):
    rng = random.Random(3000)
    operands = rcp_operands(rng, count)
    rows = []
    histogram = {}
    worst = (0, None)
    failures = 0
    for a in operands:
        y, overflow = model_rcp(a)
        rows.append((a, y, overflow))
        error = rcp_error_ulps(y, ref_div_one(a))
        if error is None or error > 1:
            failures += 1
            if failures <= 10:
                progress(f"rcp bound exceeded: a={a:08x} y={y:08x} "
                         f"softfloat={ref_div_one(a):08x}")
            continue
        histogram[error] = histogram.get(error, 0) + 1
        if error > worst[0]:
            worst = (error, a)
    write_lines(os.path.join(out_dir, "rcp.hex"), rows, "{:08x} {:08x} {:x}", 3100)
    progress(f"rcp: {len(rows)} vectors ({count} random)")
    progress(f"rcp against softfloat 1/x: ulp error histogram {dict(sorted(histogram.items()))}, "
             f"max {worst[0]} ulp" + (f" at a={worst[1]:08x}" if worst[1] is not None else ""))
    return len(rows), failures


def rcp_sweep():
    """Run the integer algorithm on every significand and compare with 1/M."""
    m = np.arange(1 << 23, 1 << 24, dtype=np.uint64)
    table = np.array(RCP_TABLE, dtype=np.uint64)
    y = table[(m >> np.uint64(16)) & np.uint64(0x7F)] << np.uint64(16)
    low_mask = np.uint64((1 << 17) - 1)
    for step in range(2):
        p = (m * y) >> np.uint64(23)
        if int(p.max()) >= 1 << 33:
            progress(f"rcp sweep: p of step {step + 1} reaches 2^33, so e would not be positive")
            return None
        e = np.uint64(1 << 33) - p
        # y * e >> 32 with e split at bit 17 to stay inside 64 bits
        upper = y * (e >> np.uint64(17))
        lower = y * (e & low_mask)
        y = (upper >> np.uint64(15)) + \
            (((upper & np.uint64((1 << 15) - 1)) << np.uint64(17)) + lower >> np.uint64(32))
        progress(f"rcp sweep: step {step + 1} p in [{int(p.min()):#x}, {int(p.max()):#x}], "
                 f"e in [{int(e.min()):#x}, {int(e.max()):#x}], "
                 f"y in [{int(y.min()):#x}, {int(y.max()):#x}]")
        low, high = RCP_D_RANGES[step]
        d_min = int(e.min()) - (1 << 32)
        d_max = int(e.max()) - (1 << 32)
        progress(f"rcp sweep: step {step + 1} d = e - 2^32 in [{d_min:#x}, {d_max:#x}]")
        if d_min < low or d_max >= high or int(y.max()) >= 1 << RCP_Y_W:
            progress(f"rcp sweep: d of step {step + 1} in [{d_min}, {d_max}] or y leaves its "
                     "hardware width")
            return None
    if int(y.max()) >> 32 or int(y.min()) >> 31 != 1:
        progress("rcp sweep: y2 left the range [2^31, 2^32) that the exponent-0 rounding below assumes")
        return None

    # round to 24 bits (value Y in [0.5, 1), exponent -1)
    keep = y >> np.uint64(8)
    guard = (y >> np.uint64(7)) & np.uint64(1)
    sticky = (y & np.uint64(0x7F)) != 0
    keep = keep + (guard & ((keep & np.uint64(1)) | sticky.astype(np.uint64)))
    result = np.where(keep >> np.uint64(24) != 0, np.uint64(127 << 23),
                      np.uint64(126 << 23) | (keep & np.uint64(0x7FFFFF)))
    operand = (np.uint64(127 << 23) | (m & np.uint64(0x7FFFFF))).astype(np.uint32)
    exact = (np.float32(1.0) / operand.view(np.float32)).view(np.uint32)
    diff = np.abs(result.astype(np.int64) - exact.astype(np.int64))
    return int(diff.max()), int(np.count_nonzero(diff)), int(y.min()), int(y.max()), result


def gen_fix(out_dir, count):
    rng = random.Random(4000)
    cases = fix_cases(rng, count)
    rows = [(a, bits, ref_fix(a, bits)) for a, bits in cases]
    write_lines(os.path.join(out_dir, "fix.hex"), rows, "{:08x} {:x} {:x}", 4100)
    progress(f"to_fixed: {len(rows)} vectors ({count} random)")
    return len(rows)


def gen_widen(out_dir, count):
    rng = random.Random(5000)
    cases = widen_cases(rng, count)
    rows = []
    disagree = 0
    for a, down in cases:
        expect = ref_widen_nextafter(a, down)
        if model_widen(a, down) != expect:
            disagree += 1
        rows.append((a, down, expect))
    write_lines(os.path.join(out_dir, "widen.hex"), rows, "{:08x} {:x} {:08x}", 5100)
    progress(f"widen: {len(rows)} vectors ({count} random), "
             f"{disagree} disagreements between nextafter and the integer model")
    return len(rows), disagree


def main():
    parser = argparse.ArgumentParser(description="Write FP32 test vectors.")
    parser.add_argument("out_dir", help="folder for the .hex vector files")
    parser.add_argument("--random", type=int, default=24000,
                        help="random vectors per operation and rounding mode")
    parser.add_argument("--sweep-hex", action="store_true",
                        help="also write rcp_sweep.hex, the reciprocal of 1.m for every significand")
    args = parser.parse_args()
    os.makedirs(args.out_dir, exist_ok=True)

    gen_add(args.out_dir, args.random)
    gen_mul(args.out_dir, args.random)
    _, rcp_failures = gen_rcp(args.out_dir, args.random)
    gen_fix(args.out_dir, args.random)
    _, widen_disagree = gen_widen(args.out_dir, args.random)

    progress("rcp: sweeping all 2^23 significands")
    sweep = rcp_sweep()
    if sweep is None:
        rcp_failures += 1
    else:
        max_ulps, inexact, y_min, y_max, results = sweep
        progress(f"rcp sweep: max {max_ulps} ulp from 1/M, {inexact} of 8388608 "
                 f"significands not correctly rounded, y2 in [{y_min:#x}, {y_max:#x}]")
        if max_ulps > 1:
            rcp_failures += 1

        # Check the sweep against the scalar model before the testbench relies on it
        for index in (0, 1, 0x12345, 0x400000, (1 << 23) - 1):
            if model_rcp((127 << 23) | index)[0] != int(results[index]):
                progress(f"rcp sweep: significand {index:#x} disagrees with the scalar model")
                rcp_failures += 1
        if args.sweep_hex:
            path = os.path.join(args.out_dir, "rcp_sweep.hex")
            with open(path, "w") as out:
                out.write("\n".join(np.char.mod("%08x", results.astype(np.uint32))) + "\n")
            progress(f"rcp sweep: {len(results)} results written to {path}")

    if rcp_failures or widen_disagree:
        progress(f"FAILED: {rcp_failures} reciprocal bound failures, "
                 f"{widen_disagree} widen model disagreements")
        return 1
    progress(f"vectors written to {args.out_dir}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
