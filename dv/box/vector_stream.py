# Ray write and request ordering for the tester vectors

import struct

import ray_model as rm

SLOTS = 256
LEVELS = 2


def f32(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def f32_value(bits):
    return struct.unpack("<f", struct.pack("<I", bits))[0]


def rand_exp_float(rng, lo_exp, hi_exp, sign=None):
    """A float with a uniformly drawn exponent, denormals at the bottom."""
    exp = rng.randint(lo_exp, hi_exp)
    if sign is None:
        sign = rng.getrandbits(1)
    if exp < -126:
        man = rng.getrandbits(23) | 1
        return (sign << 31) | man
    return (sign << 31) | ((exp + 127) << 23) | rng.getrandbits(23)


def hex_line(fields):
    return " ".join(f"{x:x}" if isinstance(x, int) else x for x in fields)


class Stream:
    """Orders ray writes and tester requests the way a scheduler would."""

    def __init__(self):
        self.lines = []
        self.writes = 0
        self.requests = 0
        self.last_write = {}
        self.last_reader = {}
        self.slot_tc = {}
        self.slot_last = {}
        self.next_slot = 0

    def new_slot(self):
        slot = self.next_slot
        self.next_slot = (self.next_slot + 1) % SLOTS
        return slot

    def write(self, level, slot, ray_in):
        ray = rm.setup(**ray_in)
        wait_res = self.last_reader.get((level, slot), -1) + 1
        fields = [
            "W", level, slot, wait_res,
            *ray_in["org"], *ray_in["direction"], ray_in["tmin"],
            ray_in.get("ray_flags", 0), ray_in.get("inst_id", 0xFFFFFFFF),
            ray_in.get("inst_flags", 0),
            *ray["rcp"], sum(int(o) << a for a, o in enumerate(ray["ovf"])),
            ray["kx"], ray["ky"], ray["kz"], ray["sx"], ray["sy"], ray["sz"],
        ]
        self.lines.append(hex_line(fields))
        self.writes += 1
        self.last_write[(level, slot)] = self.writes
        ray["ray_in"] = ray_in
        return ray

    def request(self, level, slot, tc):
        """Dependencies of the next request: writes landed, results returned."""
        wait_wr = self.last_write[(level, slot)]
        wait_res = 0
        if slot in self.slot_tc and self.slot_tc[slot] != tc:
            wait_res = self.slot_last[slot] + 1
        self.slot_tc[slot] = tc
        self.slot_last[slot] = self.requests
        self.last_reader[(level, slot)] = self.requests
        self.requests += 1
        return wait_wr, wait_res
