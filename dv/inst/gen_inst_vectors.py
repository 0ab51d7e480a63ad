#!/usr/bin/env python3
# Instance transform vectors

import argparse
import os
import random
import struct

import softfloatpy as sf

QNAN = 0x7FC00000
POS_INF = 0x7F800000
NEG_INF = 0xFF800000
MAG_MASK = 0x7FFFFFFF
SIGN_BIT = 0x80000000
FP_ONE = 0x3F800000
NEG_ZERO = 0x80000000
NUM_SLOTS = 256
LINE_PTR_MASK = (1 << 34) - 1
NO_PARTNER = 0xFFFFFFFF
DEFINED_INST_FLAGS = 0x0F

STATIC, LINE0, LINE1 = 0, 1, 2
RANDOM_SECTION, STREAM_SECTION, RATE_SECTION = 0, 1, 2

# A slot waits this many records after its last use before a new ray takes it, so that a bench
# sending the file in order never writes the world ray of a slot whose record is still in flight
SLOT_REST = 96

SPECIALS = [
    0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00001,
    0x00000001, 0x80000001, 0x007FFFFF, 0x00400000, 0x80000003, 0x00800000,
    0x7F7FFFFF, 0xFF7FFFFF, 0x3F800000, 0xBF800000, 0x3F800001, 0x33800000,
]

# Times at and beside both ends, out of range and infinite; a NaN time makes the ray invalid at
# the intake, so it never reaches the instance transformer
EDGE_TIMES = [
    0x00000000, 0x80000000, 0x3F800000, 0x00000001, 0x00800000, 0x3F7FFFFF, 0x3F800001,
    0x3F000000, 0x3F000001, 0x3EFFFFFF, 0x3DCCCCCD, 0x33800000, 0x80000001, 0xBF800000,
    0xFF800000, 0x7F800000, 0x40000000, 0x7F7FFFFF, 0xFF7FFFFF,
]

MATRIX_SPECIALS = [0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00001,
                   0x7F800001, 0x00000001, 0x807FFFFF, 0x7F7FFFFF]


def progress(message):
    print(f"gen_inst_vectors: {message}", flush=True)


# Arithmetic of the specification, round to nearest even, canonical quiet NaN


def is_nan(a):
    return (a & 0x7F800000) == 0x7F800000 and (a & 0x007FFFFF) != 0


def canon(a):
    return QNAN if is_nan(a) else a


def to_sf(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def from_sf(value):
    return int.from_bytes(value.to_bytes(), "big")


def add(a, b):
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    return canon(from_sf(sf.f32_add(to_sf(a), to_sf(b))))


def sub(a, b):
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    return canon(from_sf(sf.f32_sub(to_sf(a), to_sf(b))))


def mul(a, b):
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    return canon(from_sf(sf.f32_mul(to_sf(a), to_sf(b))))


def round_to_fp32(negative, num, exp2):
    """Round num * 2**exp2 (num > 0) to FP32, nearest even; returns (bits, overflow)."""
    sign = SIGN_BIT if negative else 0
    top = num.bit_length() - 1 + exp2
    unit = max(top, -126) - 23
    shift = unit - exp2
    if shift > 0:
        kept = num >> shift
        dropped = num & ((1 << shift) - 1)
        half = 1 << (shift - 1)
        if dropped > half or (dropped == half and kept & 1):
            kept += 1
    else:
        kept = num << -shift
    if kept == 1 << 24:
        kept >>= 1
        unit += 1
    if kept < 1 << 23:
        return sign | kept, False
    biased = unit + 23 + 127
    if biased >= 255:
        return sign | POS_INF, True
    return sign | (biased << 23) | (kept & 0x7FFFFF), False


def rcp(a):
    """Table lookup and two Newton-Raphson steps; returns (bits, overflow)."""
    sign = a & SIGN_BIT
    if is_nan(a):
        return QNAN, False
    if a & MAG_MASK == 0:
        return sign | POS_INF, False
    if a & MAG_MASK == POS_INF:
        return sign, False
    exponent = (a >> 23) & 0xFF
    fraction = a & 0x7FFFFF
    if exponent:
        m = fraction | (1 << 23)
        e = exponent - 127
    else:
        shift = 24 - fraction.bit_length()
        m = fraction << shift
        e = -126 - shift
    index = (m >> 16) & 0x7F
    y = ((2**25 + 257 + 2 * index) // (2 * (257 + 2 * index))) << 16
    for _ in range(2):
        p = (m * y) >> 23
        y = (y * (2**33 - p)) >> 32
    return round_to_fp32(sign != 0, y, -32 - e)


def clamp_time(t):
    """Clamped time: -0 and every negative value act as 0, every value above 1 as 1."""
    assert not is_nan(t), "a NaN time never reaches the instance transformer"
    if t & SIGN_BIT:
        return 0
    if t >= FP_ONE:
        return FP_ONE
    return t


def interpolate(m0, m1, raw_time):
    """Matrix at the clamped time: the ends are selected bit for bit, the inside is computed."""
    t = clamp_time(raw_time)
    if t == 0:
        return list(m0)
    if t == FP_ONE:
        return list(m1)
    weight0 = sub(FP_ONE, t)
    return [add(mul(weight0, a), mul(t, b)) for a, b in zip(m0, m1)]


def transform_row(row, org, direction):
    m0, m1, m2, m3 = row
    o = add(add(add(mul(m0, org[0]), mul(m1, org[1])), mul(m2, org[2])), m3)
    d = add(add(mul(m0, direction[0]), mul(m1, direction[1])), mul(m2, direction[2]))
    return o, d


def ray_setup(direction):
    rcps = []
    overflow = 0
    for axis in range(3):
        value, over = rcp(direction[axis])
        rcps.append(value)
        if over and direction[axis] & MAG_MASK:
            overflow |= 1 << axis
    magnitudes = [d & MAG_MASK for d in direction]
    kz = 0
    for axis in (1, 2):
        if magnitudes[axis] > magnitudes[kz]:
            kz = axis
    kx = (kz + 1) % 3
    ky = (kx + 1) % 3
    if direction[kz] & SIGN_BIT:
        kx, ky = ky, kx
    rz = rcps[kz]
    shear = (mul(direction[kx], rz), mul(direction[ky], rz), rz)
    return rcps, overflow, (kx, ky, kz), shear


def instance_ray(elements, ray):
    """Expected instance-space ray: origin, reciprocals, overflow flags, axes and shear."""
    new_org = []
    new_dir = []
    for r in range(3):
        o, d = transform_row(elements[4 * r:4 * r + 4], ray["org"], ray["dir"])
        new_org.append(o)
        new_dir.append(d)
    rcps, overflow, axes, shear = ray_setup(new_dir)
    return [*new_org, *rcps, overflow, *axes, *shear]


# Operands


def f32_bits(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def random_bits(rng):
    return rng.getrandbits(32)


def random_value(rng, scale):
    return f32_bits(rng.uniform(-scale, scale))


def operand(rng, scale, special_rate):
    draw = rng.random()
    if draw < special_rate:
        return rng.choice(SPECIALS)
    if draw < 2 * special_rate:
        return random_bits(rng)
    return random_value(rng, scale)


def matrix(rng, special_rate):
    kind = rng.randrange(4)
    elements = []
    for r in range(3):
        for c in range(4):
            if kind == 0:
                value = f32_bits(1.0) if r == c else 0
                if c == 3:
                    value = random_value(rng, 50.0)
            elif kind == 1:
                value = random_value(rng, 2.0) if c < 3 else random_value(rng, 100.0)
            elif kind == 2:
                value = operand(rng, 1e3, special_rate)
            else:
                value = random_value(rng, 1.0) if rng.random() < 0.7 else 0
            elements.append(value)
    # Some instances scale far up or down, into the denormal and overflow range
    if rng.random() < special_rate:
        scale = f32_bits(rng.choice([1e-30, 1e-38, 1e30, 3e38]))
        elements = [mul(value, scale) if i % 4 != 3 else value for i, value in enumerate(elements)]
    return elements


def second_pose(rng, m0, special_rate):
    """Time-1 matrix: a small move of m0, an unrelated matrix, or m0 itself."""
    draw = rng.random()
    if draw < 0.55:
        moved = []
        for value in m0:
            if is_nan(value) or (value & 0x7F800000) == 0x7F800000:
                moved.append(value)
            else:
                step = struct.unpack("<f", struct.pack("<I", value))[0]
                try:
                    moved.append(f32_bits(step + rng.uniform(-0.5, 0.5) * max(abs(step), 1.0)))
                except OverflowError:
                    moved.append(value)
        return moved
    if draw < 0.9:
        return matrix(rng, special_rate)
    return list(m0)


def sprinkle(rng, elements, rate):
    return [rng.choice(MATRIX_SPECIALS) if rng.random() < rate else value for value in elements]


def ray_time(rng):
    draw = rng.random()
    if draw < 0.3:
        return rng.choice(EDGE_TIMES)
    if draw < 0.8:
        return f32_bits(rng.random())
    if draw < 0.9:
        return f32_bits(rng.uniform(-4.0, 4.0))
    value = random_bits(rng)
    return value & 0xFF800000 if is_nan(value) else value


def random_ray(rng, special_rate):
    return {
        "org": [operand(rng, 100.0, special_rate) for _ in range(3)],
        "dir": [operand(rng, 1.0, special_rate) for _ in range(3)],
        "tmin": operand(rng, 1.0, special_rate),
        "mask": rng.choice([0xFF, 0x01, 0x80, rng.getrandbits(8)]),
        "flags": rng.getrandbits(8),
        "time": ray_time(rng),
    }


def record_tail(rng):
    return {
        "blas_root": rng.getrandbits(34),
        "inst_id": rng.getrandbits(32),
        "mask": rng.choice([0xFF, 0x00, rng.getrandbits(8)]),
        "flags": rng.getrandbits(8),
    }


# Vector lines


class VectorFile:
    """Record lines in sending order, with slots handed out so that open records never share one."""

    def __init__(self):
        self.lines = []
        self.next_slot = 11
        self.slot_free_at = [0] * NUM_SLOTS
        self.counts = {STATIC: 0, LINE0: 0, LINE1: 0}
        self.entered = 0

    def take_slot(self, wanted=None):
        if wanted is not None:
            assert self.slot_free_at[wanted] <= len(self.lines)
            self.slot_free_at[wanted] = 1 << 62
            return wanted
        for _ in range(NUM_SLOTS):
            slot = self.next_slot
            self.next_slot = (self.next_slot + 37) % NUM_SLOTS
            if self.slot_free_at[slot] <= len(self.lines):
                self.slot_free_at[slot] = 1 << 62
                return slot
        raise RuntimeError("no free slot; the open records exceed the slots")

    def free_slot(self, slot):
        self.slot_free_at[slot] = len(self.lines) + SLOT_REST

    def emit(self, slot, ray, kind, elements, tail, enter, setup, more, result, section, used):
        fields = [slot, *ray["org"], *ray["dir"], ray["tmin"], ray["mask"], ray["flags"], *elements,
                  tail["blas_root"] & LINE_PTR_MASK, tail["inst_id"], tail["mask"], tail["flags"], enter,
                  *(setup if setup else [0] * 13), kind, ray["time"], more, result["inst_id"],
                  result["flags"], result["blas_root"] & LINE_PTR_MASK, NO_PARTNER, section,
                  *(used if used else [0] * 12)]
        self.lines.append(fields)
        self.counts[kind] += 1
        self.entered += enter
        return len(self.lines) - 1

    def link(self, first, second):
        self.lines[first][46] = second
        self.lines[second][46] = first

    def write(self, path):
        with open(path, "w") as out:
            for fields in self.lines:
                out.write(" ".join(f"{value:x}" for value in fields) + "\n")


def static_record(vectors, section, ray, elements, tail):
    slot = vectors.take_slot()
    enter = 1 if ray["mask"] & tail["mask"] else 0
    setup = instance_ray(elements, ray) if enter else None
    vectors.emit(slot, ray, STATIC, elements, tail, enter, setup, 0, tail, section, None)
    vectors.free_slot(slot)


class MotionRecord:
    def __init__(self, ray, m0, m1, tail, junk):
        self.ray = ray
        self.m0 = m0
        self.m1 = m1
        self.tail = tail
        self.junk = junk
        self.slot = None
        self.first = None


def send_line0(vectors, section, record, slot=None):
    """Line 0; returns True when a line 1 must follow."""
    record.slot = vectors.take_slot(slot)
    passing = (record.ray["mask"] & record.tail["mask"]) != 0
    record.first = vectors.emit(record.slot, record.ray, LINE0, record.m0, record.tail, 0, None,
                                1 if passing else 0, record.tail, section, None)
    if not passing:
        vectors.free_slot(record.slot)
    return passing


def send_line1(vectors, section, record):
    used = interpolate(record.m0, record.m1, record.ray["time"])
    setup = instance_ray(used, record.ray)

    # the stash keeps the four defined instance flags, so a line 1 answers with bits 7:4 clear
    result = dict(record.tail, flags=record.tail["flags"] & DEFINED_INST_FLAGS)
    second = vectors.emit(record.slot, record.ray, LINE1, record.m1, record.junk, 1, setup, 0, result,
                          section, used)
    vectors.link(record.first, second)
    vectors.free_slot(record.slot)


def abandon(vectors, record):
    """A passing line 0 whose ray ends before line 1, as after an abort."""
    vectors.free_slot(record.slot)


def junk_tail(rng):
    if rng.random() < 0.5:
        return {"blas_root": 0, "inst_id": 0, "mask": 0, "flags": 0}
    return {"blas_root": rng.getrandbits(34), "inst_id": rng.getrandbits(32), "mask": rng.getrandbits(8),
            "flags": rng.getrandbits(8)}


def random_motion(rng, special_rate, passing=None):
    ray = random_ray(rng, special_rate)
    m0 = matrix(rng, special_rate)
    m1 = second_pose(rng, m0, special_rate)
    if rng.random() < special_rate:
        m0 = sprinkle(rng, m0, 0.3)
    if rng.random() < special_rate:
        m1 = sprinkle(rng, m1, 0.3)
    tail = record_tail(rng)
    if passing is True and ray["mask"] & tail["mask"] == 0:
        tail["mask"] = ray["mask"] | 1
        ray["mask"] |= 1
    if passing is False:
        tail["mask"] = ray["mask"] ^ 0xFF
    return MotionRecord(ray, m0, m1, tail, junk_tail(rng))


# Limit cases of the interpolation


def fixed_ray(time, org=(1.0, 2.0, 3.0), direction=(0.5, 0.25, 1.0)):
    return {"org": [f32_bits(v) for v in org], "dir": [f32_bits(v) for v in direction], "tmin": 0,
            "mask": 0xFF, "flags": 0, "time": time}


def fixed_tail(inst_id):
    return {"blas_root": 0x123456789 + inst_id, "inst_id": inst_id, "mask": 0x0F, "flags": inst_id & 0xF}


def limit_cases(rng):
    """Motion records (and a static one) whose elements the selection at the ends decides."""
    ones = [FP_ONE] * 12
    negative_zeros = [NEG_ZERO] * 12
    pose = [f32_bits(v) for v in (0.0, 1.0, 0.0, 5.0, -1.0, 0.0, 0.0, -2.0, 0.0, 0.0, 2.0, 0.5)]
    threes = [f32_bits(3.0)] * 12
    records = []
    just_inside = [0x00000001, 0x00800000, 0x33800000, 0x3F7FFFFF]

    # -0 selected at time 0 stays -0, the smallest positive time computes +0
    for time in [0x00000000, 0x80000000, 0xBF800000, NEG_INF, 0x80000001] + just_inside:
        records.append(MotionRecord(fixed_ray(time), negative_zeros, ones, fixed_tail(1), junk_tail(rng)))
    for time in [FP_ONE, 0x3F800001, POS_INF, 0x40000000, 0x3F7FFFFF]:
        records.append(MotionRecord(fixed_ray(time), ones, negative_zeros, fixed_tail(2), junk_tail(rng)))

    # an infinity or a NaN in the matrix that is not selected has no effect at the ends
    for special in (POS_INF, NEG_INF, QNAN, 0xFFC00001, 0x7F800001):
        for time in [0x00000000, 0x80000000, 0xC0000000] + just_inside:
            records.append(MotionRecord(fixed_ray(time), pose, [special] * 12, fixed_tail(3), junk_tail(rng)))
        for time in [FP_ONE, POS_INF, 0x40400000, 0x3F7FFFFF, 0x00000001]:
            records.append(MotionRecord(fixed_ray(time), [special] * 12, pose, fixed_tail(4), junk_tail(rng)))

    # opposite infinities give a NaN inside, one infinity gives that infinity
    for time in (0x3F000000, 0x00000001, 0x3F7FFFFF):
        records.append(MotionRecord(fixed_ray(time), [POS_INF] * 12, [NEG_INF] * 12, fixed_tail(5), junk_tail(rng)))
        records.append(MotionRecord(fixed_ray(time), [POS_INF] * 12, pose, fixed_tail(6), junk_tail(rng)))

    # equal matrices need not give the static result inside
    for time in (0x3DCCCCCD, 0x3F000000, 0x00000000, FP_ONE):
        records.append(MotionRecord(fixed_ray(time), threes, threes, fixed_tail(7), junk_tail(rng)))
    records.append(MotionRecord(fixed_ray(0x3DCCCCCD), pose, pose, fixed_tail(8), junk_tail(rng)))

    # signed zeros and denormals in both matrices
    mixed0 = [rng.choice([0, NEG_ZERO, 0x00000001, 0x80000001, 0x007FFFFF]) for _ in range(12)]
    mixed1 = [rng.choice([0, NEG_ZERO, 0x00000001, 0x80000001, 0x007FFFFF]) for _ in range(12)]
    for time in (0x00000000, 0x80000000, 0x3F000000, FP_ONE, 0x00000001, 0x3F7FFFFF):
        records.append(MotionRecord(fixed_ray(time), mixed0, mixed1, fixed_tail(9), junk_tail(rng)))
    return records, [threes, pose]


def check_example():
    """The specification's example: 3.0 in both matrices at t = 0.1 gives 0x403FFFFF."""
    three = f32_bits(3.0)
    got = interpolate([three], [three], f32_bits(0.1))[0]
    if got != 0x403FFFFF:
        raise SystemExit(f"gen_inst_vectors: FAIL, 3.0 at t = 0.1 gives {got:08x}, the specification 403fffff")


# Sections


def random_section(vectors, rng, count, special_rate):
    """Limit cases, then a random mix of static and motion records, some line 0s left without a line 1."""
    records, static_matrices = limit_cases(rng)
    for record in records:
        if send_line0(vectors, RANDOM_SECTION, record):
            send_line1(vectors, RANDOM_SECTION, record)
    for elements in static_matrices:
        static_record(vectors, RANDOM_SECTION, fixed_ray(0x3DCCCCCD), elements, fixed_tail(10))

    # a line 0 left without its line 1 is followed, once its slot has rested, by a new ray's motion
    # record in the same slot, whose line 1 must not see the old line 0
    open_records = []
    revisits = []
    while len(vectors.lines) < count or open_records or revisits:
        due = [entry for entry in open_records if entry[0] <= len(vectors.lines)]
        if due or (len(vectors.lines) >= count and open_records):
            entry = due[0] if due else open_records[0]
            open_records.remove(entry)
            send_line1(vectors, RANDOM_SECTION, entry[1])
            continue
        ready = [slot for slot in revisits if vectors.slot_free_at[slot] <= len(vectors.lines)]
        if ready or (len(vectors.lines) >= count and revisits):
            if not ready:
                static_record(vectors, RANDOM_SECTION, random_ray(rng, special_rate), matrix(rng, special_rate),
                              record_tail(rng))
                continue
            revisits.remove(ready[0])
            record = random_motion(rng, special_rate, passing=True)
            send_line0(vectors, RANDOM_SECTION, record, ready[0])
            open_records.append((len(vectors.lines) + rng.randint(0, 20), record))
            continue
        draw = rng.random()
        if draw < 0.4:
            static_record(vectors, RANDOM_SECTION, random_ray(rng, special_rate), matrix(rng, special_rate),
                          record_tail(rng))
            continue
        record = random_motion(rng, special_rate)
        if not send_line0(vectors, RANDOM_SECTION, record):
            continue
        if rng.random() < 0.04:
            abandon(vectors, record)
            revisits.append(record.slot)
            continue
        open_records.append((len(vectors.lines) + rng.randint(0, 20), record))


def stream_section(vectors, rng, count, special_rate):
    """Static records, line 0s and line 1s mixed, each line 1 far enough behind its line 0 that a
    bench sending back to back keeps the queue full."""
    open_records = []
    start = len(vectors.lines)
    while len(vectors.lines) - start < count or open_records:
        due = [entry for entry in open_records if entry[0] <= len(vectors.lines)]
        if due and rng.random() < 0.7 or len(vectors.lines) - start >= count:
            entry = due[0] if due else open_records[0]
            open_records.remove(entry)
            send_line1(vectors, STREAM_SECTION, entry[1])
            continue
        if rng.random() < 0.35:
            static_record(vectors, STREAM_SECTION, random_ray(rng, special_rate), matrix(rng, special_rate),
                          record_tail(rng))
            continue
        record = random_motion(rng, special_rate, passing=(rng.random() < 0.85))
        if send_line0(vectors, STREAM_SECTION, record):
            open_records.append((len(vectors.lines) + rng.randint(24, 48), record))


def rate_section(vectors, rng, count, window, special_rate):
    """Motion records with passing masks only: window line 0s ahead, then line 1 and line 0 in turn."""
    records = [random_motion(rng, special_rate, passing=True) for _ in range(count)]
    for k in range(min(window, count)):
        send_line0(vectors, RATE_SECTION, records[k])
    for k in range(count):
        send_line1(vectors, RATE_SECTION, records[k])
        if k + window < count:
            send_line0(vectors, RATE_SECTION, records[k + window])


def main():
    parser = argparse.ArgumentParser(description="Instance transform vectors")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=4000, help="record lines of the random section")
    parser.add_argument("--stream-count", type=int, default=1200, help="record lines of the mixed stream")
    parser.add_argument("--rate-count", type=int, default=300, help="motion records of the rate stream")
    parser.add_argument("--rate-window", type=int, default=32, help="line 0s sent ahead of their line 1s")
    parser.add_argument("--special-rate", type=float, default=0.08)
    parser.add_argument("--out", required=True)
    options = parser.parse_args()

    check_example()
    rng = random.Random(options.seed)
    os.makedirs(os.path.dirname(os.path.abspath(options.out)), exist_ok=True)
    vectors = VectorFile()

    # build the three sections in sending order
    progress(f"random section of {options.count} record lines with seed {options.seed}")
    random_section(vectors, rng, options.count, options.special_rate)
    first_stream = len(vectors.lines)
    progress(f"mixed stream of {options.stream_count} record lines")
    stream_section(vectors, rng, options.stream_count, options.special_rate)
    first_rate = len(vectors.lines)
    progress(f"rate stream of {options.rate_count} motion records, window {options.rate_window}")
    rate_section(vectors, rng, options.rate_count, options.rate_window, options.special_rate)

    vectors.write(options.out)
    progress(f"wrote {len(vectors.lines)} record lines to {options.out}: {vectors.counts[STATIC]} static, "
             f"{vectors.counts[LINE0]} line 0, {vectors.counts[LINE1]} line 1, {vectors.entered} entered; "
             f"sections start at lines 0, {first_stream} and {first_rate}")


if __name__ == "__main__":
    main()
