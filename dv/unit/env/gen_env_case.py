#!/usr/bin/env python3
# =============================================================================
# gen_env_case.py : envelope unit stimulus and expected stream
# =============================================================================
"""Write the stimulus and the expected outputs of one envelope unit case.

The expected values follow the specification's section "Envelope-tracking
supply output" in Python integers, and nothing is taken from the RTL or from
its table generator.
"""

import argparse
import math
import pathlib
import random
from fractions import Fraction

LANES = 4
FILL_EDGES = 48
TRANSMIT_AHEAD = 26
LOOKAHEAD = 7
SETTLE_EDGES = 20
SEGMENTS = 64
BANKS = 2
WINDOW_WORDS = BANKS * SEGMENTS
CODE_MAX = 0xFFFF
DELAY_MIN = -1024
DELAY_MAX = 3072

RESET_SETTINGS = {
    "enable": 0,
    "const_code": 0xFFFF,
    "bank": 0,
    "delay": 0,
    "floor_code": 0,
    "ceiling_code": 0xFFFF,
    "fir": (0x10000, 0, 0, 0, 0, 0, 0, 0),
}

FIR_SETS = {
    "identity": (65536, 0, 0, 0, 0, 0, 0, 0),
    "lowpass": (14000, 12200, 7800, 3300, 400, -800, -700, -300),
    "negative": (90000, -20000, 9000, -4000, 2000, -1000, 500, -250),
    "saturating": (131071, 131071, 131071, -131072, 131071, 131071, 131071, 131071),
    "average": (8738, 8738, 8738, 8738, 8738, 8738, 8738, 8738),
}


# -----------------------------------------------------------------------------
# Path of the specification
# -----------------------------------------------------------------------------
def root_table():
    """Q[j] = round(2^20 sqrt(j / 512)) half up, j = 128..512."""
    table = {}
    for j in range(128, 513):
        # the largest q with (q - 1/2)^2 <= 2^40 j / 512, as no tie can occur
        target = (1 << 40) * j // 512
        q = math.isqrt(target)
        if (2 * q + 1) ** 2 <= 4 * target:
            q += 1
        table[j] = q
    return table


ROOT = root_table()


def weight_table():
    table = []
    for phi in range(64):
        mu = Fraction(phi, 64)
        exact = [-mu * (mu - 1) * (mu - 2) / 6, (mu + 1) * (mu - 1) * (mu - 2) / 2,
                 -(mu + 1) * mu * (mu - 2) / 2, (mu + 1) * mu * (mu - 1) / 6]
        scaled = [math.floor(w * 65536 + Fraction(1, 2)) for w in exact]
        scaled[1] = 65536 - scaled[0] - scaled[2] - scaled[3]
        table.append(scaled)
    return table


WEIGHTS = weight_table()


def square_root(s):
    if s == 0:
        return 0
    b = s.bit_length() - 1
    e = (31 - b) >> 1
    n = s << (2 * e)
    j = n >> 23
    r = (n >> 11) % 4096
    w = ROOT[j] + ((ROOT[j + 1] - ROOT[j]) * r) // 4096
    return w >> (1 + e)


def magnitude(i, q, clip_enable, level):
    s = i * i + q * q
    if clip_enable:
        s = min(s, level * level)
    return min(square_root(s), 1 << 18)


def shaped(a, bank):
    if a == 1 << 18:
        index, f = 63, 4096
    else:
        index, f = a >> 12, a % 4096
    value, slope = bank[index]
    return 16 * value + (slope * f) // 256


def saturate(value, width):
    top = (1 << (width - 1)) - 1
    return max(-top - 1, min(top, value))


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def reset_tables():
    return [[(1024 * i, 1024) for i in range(SEGMENTS)] for _ in range(BANKS)]


def word_of(entry):
    value, slope = entry
    return ((slope & 0xFFFF) << 16) | value


def entry_of(word):
    return word & 0xFFFF, signed(word >> 16, 16)


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
class Case:
    """One line per edge: inputs before it, and the apply and reset plan."""

    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.lines = []
        self.active = dict(RESET_SETTINGS)
        self.shadow_bank = 0
        self.last_apply = None
        self.in_reset = True
        self.traffic = "random"
        self.clip_enable = 0
        self.clip_level = 32767
        self.requests = []
        self.written = [[None] * SEGMENTS for _ in range(BANKS)]

    # samples of one group by the traffic mode
    def group(self):
        rng = self.rng
        mode = self.traffic
        samples = []
        for _ in range(LANES):
            if mode == "zero":
                i, q = 0, 0
            elif mode == "full":
                angle = rng.uniform(0, 2 * math.pi)
                radius = rng.choice([32767, 32768, 46340, 46341, 1e9])
                i = max(-32768, min(32767, round(radius * math.cos(angle))))
                q = max(-32768, min(32767, round(radius * math.sin(angle))))
                if rng.random() < 0.1:
                    i, q = -32768, -32768
            elif mode == "ofdm":
                i = max(-32768, min(32767, round(rng.gauss(0, 7000))))
                q = max(-32768, min(32767, round(rng.gauss(0, 7000))))
            elif mode == "alternate":
                # full scale on the even lanes, about a quarter on the odd lanes
                if len(samples) % 2 == 0:
                    i, q = rng.choice([(-32768, -32768), (32767, 32767), (32767, -32768)])
                else:
                    i, q = rng.randint(7000, 9000), rng.randint(-1000, 1000)
            elif mode == "small":
                i, q = rng.randint(-64, 64), rng.randint(-64, 64)
            else:
                i, q = rng.randint(-32768, 32767), rng.randint(-32768, 32767)
            samples.append((i, q))
        return samples

    def line(self, apply=0, request=None):
        entry = {
            "rst_n": 0 if self.in_reset else 1,
            "v": self.group(),
            "clip_enable": self.clip_enable,
            "clip_level": self.clip_level,
            "apply": apply,
            "settings": dict(self.active),
            "shadow_bank": self.shadow_bank,
            "request": request,
        }
        self.lines.append(entry)

    def run(self, edges):
        for _ in range(edges):
            self.line()

    def reset(self, edges):
        self.in_reset = True
        self.active = dict(RESET_SETTINGS)
        self.shadow_bank = 0
        self.last_apply = None
        for _ in range(edges):
            self.line()
        self.in_reset = False

    def settle(self, ahead=0):
        """Lines until an apply edge ahead lines after the last line keeps the spacing."""
        if self.last_apply is not None:
            while len(self.lines) - 1 + ahead < self.last_apply + SETTLE_EDGES:
                self.line()

    def apply(self, requests=None, **fields):
        """Apply edge D is the second line added here, the line after it
        carries the pulse. requests maps an edge offset from D (-1 to 23) to a
        window request."""
        requests = requests or {}
        bank = fields.pop("bank", self.shadow_bank)
        self.settle(ahead=2)
        self.line(request=requests.get(-1))
        self.shadow_bank = bank
        self.line(request=requests.get(0))
        assert self.lines[-2]["rst_n"] == 1
        self.last_apply = len(self.lines) - 1
        self.active.update(fields)
        self.active["bank"] = self.shadow_bank
        self.line(apply=1, request=requests.get(1))
        for offset in range(2, 24):
            if any(o >= offset for o in requests):
                self.line(request=requests.get(offset))

    def free_bank(self):
        for b in range(BANKS):
            if b != self.active["bank"] and b != self.shadow_bank:
                return b
        return None

    def access(self, write, address, data=0, strobe=0xF, gap=1):
        self.line(request=(write, address, data, strobe))
        self.run(gap)

    def write_bank(self, bank, entries, strobe=0xF):
        for index, entry in enumerate(entries):
            self.access(1, 0x100 * bank + 4 * index, word_of(entry), strobe)


def random_bank(rng, style):
    entries = []
    if style == "detrough":
        floor = rng.randint(8000, 20000)
        for i in range(SEGMENTS):
            x0, x1 = i / 64, (i + 1) / 64
            y0 = math.sqrt(floor ** 2 + (65535 * x0) ** 2)
            y1 = math.sqrt(floor ** 2 + (65535 * x1) ** 2)
            entries.append((min(65535, round(y0)), round(y1 - y0)))
    else:
        for _ in range(SEGMENTS):
            entries.append((rng.randint(0, 65535), rng.randint(-32768, 32767)))
    return entries


# -----------------------------------------------------------------------------
# Scenarios
# -----------------------------------------------------------------------------
def delay_choices():
    return [-1024, -1023, -1, 0, 1, 63, 64, 65, 127, -64, -65, 3071, 3072, 1600, -500]


def scenario_mixed(case, long_run):
    rng = case.rng
    case.reset(4)
    case.traffic = "ofdm"
    case.run(60)
    case.apply(enable=1)
    case.run(80)
    epochs = 26 if long_run else 12
    for epoch in range(epochs):
        fields = {}
        if rng.random() < 0.8:
            fields["delay"] = rng.choice(delay_choices())
        if rng.random() < 0.5:
            fields["fir"] = FIR_SETS[rng.choice(sorted(FIR_SETS))]
        if rng.random() < 0.3:
            fields["fir"] = tuple(rng.randint(-131072, 131071) >> rng.randint(0, 6)
                                  for _ in range(8))
        if rng.random() < 0.4:
            low = rng.randint(0, 30000)
            fields["floor_code"] = low
            fields["ceiling_code"] = rng.choice([65535, rng.randint(low, 65535),
                                                 rng.randint(0, 65535)])
        if rng.random() < 0.15:
            fields["enable"] = 0
            fields["const_code"] = rng.randint(0, 65535)
        elif case.active["enable"] == 0:
            fields["enable"] = 1
        if rng.random() < 0.4:
            free = case.free_bank()
            if free is not None:
                case.write_bank(free, random_bank(rng, rng.choice(["detrough", "random"])))
                fields["bank"] = free
        case.traffic = rng.choice(["ofdm", "random", "full", "zero", "small", "ofdm"])
        case.clip_enable = rng.randint(0, 1)
        case.clip_level = rng.choice([32767, 20000, rng.randint(0, 32767), 0])
        case.apply(**fields)
        # a read of the active bank and a write that it refuses
        case.access(0, 0x100 * case.active["bank"] + 4 * rng.randint(0, 63))
        case.access(1, 0x100 * case.active["bank"] + 4 * rng.randint(0, 63), rng.getrandbits(32))
        case.run(rng.randint(40, 140))
        if epoch == epochs // 2:
            case.reset(rng.randint(1, 5))
            case.run(30)
            case.apply(enable=1, delay=3072)
            case.run(100)


def scenario_window(case):
    rng = case.rng
    case.reset(3)
    case.traffic = "ofdm"
    case.run(30)
    case.apply(enable=1)
    case.run(30)

    # reset values, unmapped words and byte strobes
    for address in (0x000, 0x0FC, 0x100, 0x1FC, 0x200, 0x3FC, 0xFFFC, 0x102, 0x001):
        case.access(0, address)
    case.access(1, 0x200, 0x12345678)
    case.access(1, 0x101, 0x12345678)
    for strobe in (0x1, 0x2, 0x4, 0x8, 0x5, 0xA, 0x0, 0xF):
        case.access(1, 0x100 + 4 * strobe, rng.getrandbits(32), strobe)
        case.access(0, 0x100 + 4 * strobe)

    # writes into the active bank and into the bank named in the shadow
    case.access(1, 0x000, 0xDEADBEEF)
    case.shadow_bank = 1
    case.run(2)
    case.access(1, 0x104, 0xDEADBEEF)
    case.shadow_bank = 0
    case.run(2)

    # a new shape in bank 1, switched in under traffic, with a write to the
    # replaced bank at one edge from just before the apply to after its hold
    case.write_bank(1, random_bank(rng, "detrough"))
    for offset in (-1, 0, 1, 2, 10, 19, 20, 21, 22, 23):
        target = case.active["bank"]
        request = (1, 0x100 * target + 4 * rng.randint(0, 63), rng.getrandbits(32), 0xF)
        case.apply(requests={offset: request}, bank=1 - target)
        case.run(3)
        case.access(0, 0x100 * target + 4 * rng.randint(0, 63))
        case.run(rng.randint(10, 40))

    # a write to the free bank is taken and read back
    free = case.free_bank()
    case.access(1, 0x100 * free + 0x40, 0x0400_1000)
    case.access(0, 0x100 * free + 0x40)
    case.write_bank(free, random_bank(rng, "random"))
    case.apply(bank=free, delay=-1024)
    case.run(200)


def scenario_reset(case):
    rng = case.rng
    case.reset(2)
    case.traffic = "ofdm"
    case.run(20)
    case.apply(enable=1, delay=3072, fir=FIR_SETS["lowpass"])
    case.run(120)
    for length in (1, 2, 7):
        case.reset(length)
        case.run(rng.randint(55, 90))
        case.apply(enable=1, delay=rng.choice([3072, -1024, 0]))
        case.run(90)
    # reset inside the fill, and right after an apply that switched banks
    case.reset(3)
    case.run(20)
    case.reset(1)
    case.run(60)
    case.write_bank(1, random_bank(rng, "detrough"))
    case.apply(enable=1, bank=1, delay=-1000)
    case.run(4)
    case.reset(2)
    case.access(1, 0x000, 0x0001_0002)
    case.access(0, 0x000)
    case.run(100)


def scenario_sweep(case):
    rng = case.rng
    case.reset(3)
    case.traffic = "ofdm"
    case.run(40)
    case.apply(enable=1)
    case.run(60)
    for delay in (-1024, -1023, -1, 0, 1, 63, 64, 3071, 3072):
        for name in ("identity", "lowpass", "negative"):
            case.apply(delay=delay, fir=FIR_SETS[name])
            case.run(30)
    case.traffic = "full"
    case.clip_enable = 0
    for name in sorted(FIR_SETS):
        case.apply(fir=FIR_SETS[name], delay=rng.choice(delay_choices()))
        case.run(40)
    case.clip_enable = 1
    for level in (32767, 30000, 1, 0):
        case.clip_level = level
        case.run(40)
    case.traffic = "zero"
    case.apply(fir=FIR_SETS["identity"], delay=0)
    case.run(60)
    case.traffic = "ofdm"
    case.clip_enable = 0
    for low, high in ((0, 65535), (30000, 65535), (0, 20000), (25000, 25000), (40000, 10000)):
        case.apply(floor_code=low, ceiling_code=high)
        case.run(40)
    for code in (0, 0x1234, 0xFFFF):
        case.apply(enable=0, const_code=code)
        case.run(40)
    case.apply(enable=1, floor_code=0, ceiling_code=65535)
    case.run(60)

    # F saturates on the even lanes and reaches the odd lanes' codes through
    # the side weights of the fractional delay
    steep = [(1024 * i, 1024) for i in range(SEGMENTS)]
    steep[SEGMENTS - 1] = (1024 * (SEGMENTS - 1), 32767)
    free = case.free_bank()
    case.write_bank(free, steep)
    case.traffic = "alternate"
    for delay in (-1, 1, -33):
        case.apply(bank=free, fir=(131071, 0, 0, 0, 0, 0, 0, 0), delay=delay)
        case.run(50)


SCENARIOS = {
    "mixed": lambda case: scenario_mixed(case, False),
    "long": lambda case: scenario_mixed(case, True),
    "window": scenario_window,
    "reset": scenario_reset,
    "sweep": scenario_sweep,
}


# -----------------------------------------------------------------------------
# Expected outputs
# -----------------------------------------------------------------------------
def expected(lines):
    out = []
    tables = reset_tables()
    replaced = []
    start = None
    filtered = {}
    shaped_of = {}
    bank_of = {}

    def settings(edge):
        return lines[start + edge]["settings"]

    def h_value(j):
        if j not in shaped_of:
            group = j // LANES
            line = lines[start + group]
            i, q = line["v"][j % LANES]
            a = magnitude(i, q, line["clip_enable"], line["clip_level"])
            shaped_of[j] = shaped(a, bank_of[group])
        return shaped_of[j]

    def f_value(j):
        if j not in filtered:
            coef = [signed(c, 18) for c in settings(j // LANES + LOOKAHEAD)["fir"]]
            p = coef[0] * h_value(j)
            for t in range(1, 8):
                p += coef[t] * (h_value(j - t) + h_value(j + t))
            filtered[j] = saturate(p >> 14, 24)
        return filtered[j]

    def codes(k):
        s = settings(k + LOOKAHEAD)
        if not s["enable"]:
            return [s["const_code"]] * LANES, False
        d = s["delay"]
        result = []
        clamped = False
        for lane in range(LANES):
            n = LANES * k + lane
            p = 64 * n - d
            m, phi = p // 64, p % 64
            g = sum(WEIGHTS[phi][t + 1] * f_value(m + t) for t in range(-1, 3))
            x = (g + (1 << 21)) >> 22
            c = min(max(x, s["floor_code"]), s["ceiling_code"])
            clamped = clamped or c != x
            result.append(c)
        return result, clamped

    for index, line in enumerate(lines):
        if not line["rst_n"]:
            tables = reset_tables()
            replaced = []
            start = None
            filtered.clear()
            shaped_of.clear()
            bank_of.clear()
            out.append((0, [CODE_MAX] * LANES, 0, 0, 0, 0))
            continue
        if start is None:
            start = index
        edge = index - start

        # the bank of this group and its contents at its clip input edge
        bank_of[edge] = [list(e) for e in tables[line["settings"]["bank"]]]

        # window access at this edge
        ack = err = rdata = 0
        if line["apply"] and edge > 0:
            replaced.append((edge - 1, lines[index - 1]["settings"]["bank"]))
        if line["request"] is not None:
            write, address, data, strobe = line["request"]
            ack = 1
            mapped = address < 4 * WINDOW_WORDS and address % 4 == 0
            bank, entry = (address >> 8) & 1, (address >> 2) % SEGMENTS
            refused = (bank == line["settings"]["bank"] or bank == line["shadow_bank"]
                       or any(d <= edge <= d + SETTLE_EDGES and b == bank for d, b in replaced))
            if not mapped:
                err = 1
            elif write and refused:
                err = 1
            elif write:
                word = word_of(tables[bank][entry])
                for byte in range(4):
                    if strobe >> byte & 1:
                        mask = 0xFF << (8 * byte)
                        word = (word & ~mask) | (data & mask)
                tables[bank][entry] = entry_of(word)
            else:
                rdata = word_of(tables[bank][entry])

        if edge < FILL_EDGES:
            out.append((1, [CODE_MAX] * LANES, 0, ack, err, rdata))
        else:
            result, clamped = codes(edge - TRANSMIT_AHEAD)
            out.append((1, result, int(clamped), ack, err, rdata))
    return out


# -----------------------------------------------------------------------------
# Files
# -----------------------------------------------------------------------------
# one line per edge with the inputs driven before it
def stim_text(line):
    v = 0
    for lane, (i, q) in enumerate(line["v"]):
        v |= (((q & 0xFFFF) << 16) | (i & 0xFFFF)) << (32 * lane)
    s = line["settings"]
    fir = 0
    for t, c in enumerate(s["fir"]):
        fir |= (c & 0x3FFFF) << (18 * t)
    request = line["request"] or (0, 0, 0, 0)
    fields = [
        f"{line['rst_n']:x}", f"{v:032x}", f"{line['clip_enable']:x}",
        f"{line['clip_level']:04x}", f"{line['apply']:x}", f"{s['enable']:x}",
        f"{s['const_code']:04x}", f"{s['bank']:x}", f"{s['delay'] & 0x1FFF:04x}",
        f"{s['floor_code']:04x}", f"{s['ceiling_code']:04x}", f"{fir:036x}",
        f"{line['shadow_bank']:x}", f"{1 if line['request'] else 0:x}", f"{request[0]:x}",
        f"{request[1]:04x}", f"{request[2]:08x}", f"{request[3]:x}",
    ]
    return " ".join(fields)


# one line per edge with the outputs after it
def expect_text(row):
    valid, codes, clamped, ack, err, rdata = row
    data = 0
    for lane, code in enumerate(codes):
        data |= code << (16 * lane)
    return f"{valid:x} {data:016x} {clamped:x} {ack:x} {err:x} {rdata:08x} 00"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("out", help="folder for stim.txt and exp.txt")
    parser.add_argument("--scenario", choices=sorted(SCENARIOS), default="mixed")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    case = Case(args.seed)
    SCENARIOS[args.scenario](case)
    for line in case.lines:
        s = line["settings"]
        assert DELAY_MIN <= s["delay"] <= DELAY_MAX
    rows = expected(case.lines)

    folder = pathlib.Path(args.out)
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "stim.txt").write_text("".join(stim_text(line) + "\n" for line in case.lines))
    (folder / "exp.txt").write_text("".join(expect_text(row) + "\n" for row in rows))
    checked = sum(1 for line in case.lines if line["rst_n"])
    refused = sum(1 for row in rows if row[4])
    clamped = sum(1 for row in rows if row[2])
    print(f"{args.scenario}: {len(case.lines)} edges, {checked} out of reset, "
          f"{refused} error answers, {clamped} clamped beats")


if __name__ == "__main__":
    main()
