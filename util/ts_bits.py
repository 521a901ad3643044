#!/usr/bin/env python3
import random
import sys

MASK = 0xFFFFFFFF
PERIODS = (1, 10, 100, 1000, 10**4, 10**5, 10**6)
FRAME_RECORDS = (128, 256, 512)
STREAMS = 6  # per period and frame size
RECORDS = 8192  # per stream
POPULATION = 1050  # short streams, each coded at every frame size
POPULATION_RECORDS = 2048
JITTER_FRACTION = 0.05
JITTER_MAX = 60
TARGET = 1.5  # bits per timestamp
SEED = 2024

# (prefix, field bits, lowest residual, highest residual)
CLASSES = (
    ("10", 7, -64, 63),
    ("110", 9, -256, 255),
    ("1110", 12, -2048, 2047),
    ("1111", 32, -(2**31), 2**31 - 1),
)


def signed32(value):
    value &= MASK
    return value - (1 << 32) if value & 0x80000000 else value


# CODER STATE

class TsState:
    """Per-stream timestamp and value predictor of the TS payload."""

    def __init__(self):
        self.ref = 0
        self.delta = 0
        self.prev_t = 0
        self.prev_r = 0
        self.prev2_r = 0
        self.prev_anchor = False
        self.prev2_anchor = False
        self.prev_v = 0

    def open_frame(self, first_ts, start_delta):
        self.delta = start_delta
        self.ref = (first_ts - start_delta) & MASK
        self.prev_t = (first_ts - start_delta) & MASK
        self.prev_r = 0
        self.prev2_r = 0
        self.prev_anchor = False
        self.prev2_anchor = False
        self.prev_v = 0

    def predict(self):
        return (self.ref + self.delta) & MASK

    def update(self, t, r):
        small = -64 <= r <= 63
        ramp = (small and self.prev_r != 0 and r != self.prev_r
                and (self.prev2_r != 0 or self.prev2_anchor)
                and r - self.prev_r == self.prev_r - self.prev2_r)
        anchor = r != 0 and (self.delta == 0 or not small or ramp)
        if r == 0:
            self.ref = t
        elif anchor:
            self.delta = (t - self.prev_t) & MASK
            self.ref = t
        elif r != self.prev_r:
            self.ref = (self.ref + self.delta) & MASK
        else:
            self.ref = t
        self.prev_t = t
        self.prev2_r = self.prev_r
        self.prev2_anchor = self.prev_anchor
        self.prev_r = 0 if anchor else r
        self.prev_anchor = anchor


# BIT STREAM

class BitWriter:
    def __init__(self):
        self.parts = []
        self.length = 0

    def put(self, value, bits):
        if bits:
            self.parts.append(format(value & ((1 << bits) - 1), f"0{bits}b"))
            self.length += bits

    def put_bits(self, text):
        self.parts.append(text)
        self.length += len(text)

    def to_bytes(self):
        text = "".join(self.parts)
        text += "0" * (-len(text) % 8)
        return int(text, 2).to_bytes(len(text) // 8, "big") if text else b""


class BitReader:
    def __init__(self, payload):
        self.text = "".join(format(byte, "08b") for byte in payload)
        self.position = 0

    def get(self, bits):
        if self.position + bits > len(self.text):
            raise ValueError("payload ends inside a code")
        value = int(self.text[self.position:self.position + bits] or "0", 2)
        self.position += bits
        return value

    def get_signed(self, bits):
        value = self.get(bits)
        return value - (1 << bits) if value >> (bits - 1) else value


# ENCODER AND DECODER

def encode_timestamp(writer, state, t):
    r = signed32(t - state.predict())
    if r == 0:
        writer.put_bits("0")
        bits = 1
    else:
        prefix, field, _, _ = next(c for c in CLASSES if c[2] <= r <= c[3])
        writer.put_bits(prefix)
        writer.put(r, field)
        bits = len(prefix) + field
    state.update(t, r)
    return bits


def encode_value(writer, state, v):
    d = signed32(v - state.prev_v)
    z = ((d << 1) ^ (d >> 31)) & MASK
    if z == 0:
        writer.put_bits("00")
    elif z < 1 << 8:
        writer.put_bits("01")
        writer.put(z, 8)
    elif z < 1 << 16:
        writer.put_bits("10")
        writer.put(z, 16)
    else:
        writer.put_bits("11")
        writer.put(z, 32)
    state.prev_v = v


def encode_frame(state, records):
    """Returns the header fields, the payload and the timestamp code bits."""
    first_ts = records[0][0]
    start_delta = state.delta
    state.open_frame(first_ts, start_delta)
    writer = BitWriter()
    ts_bits = 0
    for t, v in records:
        ts_bits += encode_timestamp(writer, state, t)
        encode_value(writer, state, v)
    header = {"first_ts": first_ts, "start_delta": start_delta, "raw_len": 8 * len(records)}
    return header, writer.to_bytes(), ts_bits


def decode_frame(header, payload):
    """Decodes a frame from its header and payload alone.

    The decoder keeps its own copy of the state rules, so that a slip on
    either side shows up as a round-trip failure.
    """
    delta = header["start_delta"]
    ref = (header["first_ts"] - delta) & MASK
    prev_t = ref
    prev_r = prev2_r = 0
    prev_anchor = prev2_anchor = False
    prev_v = 0
    reader = BitReader(payload)
    records = []
    ts_bits = 0
    for _ in range(header["raw_len"] // 8):
        start = reader.position
        if reader.get(1) == 0:
            r = 0
        elif reader.get(1) == 0:
            r = reader.get_signed(7)
        elif reader.get(1) == 0:
            r = reader.get_signed(9)
        elif reader.get(1) == 0:
            r = reader.get_signed(12)
        else:
            r = reader.get_signed(32)
        t = (ref + delta + r) & MASK
        ts_bits += reader.position - start

        step = r - prev_r
        ramp = (prev_r != 0 and step != 0 and step == prev_r - prev2_r
                and (prev2_r != 0 or prev2_anchor))
        prev2_r, prev2_anchor = prev_r, prev_anchor
        if r == 0:
            ref = t
            prev_r, prev_anchor = 0, False
        elif delta == 0 or not -64 <= r <= 63 or ramp:
            delta = (t - prev_t) & MASK
            ref = t
            prev_r, prev_anchor = 0, True
        elif step != 0:
            ref = (ref + delta) & MASK
            prev_r, prev_anchor = r, False
        else:
            ref = t
            prev_r, prev_anchor = r, False
        prev_t = t

        prefix = reader.get(2)
        z = reader.get((0, 8, 16, 32)[prefix])
        v = (prev_v + ((z >> 1) ^ -(z & 1))) & MASK
        prev_v = v
        records.append((t, v))

    tail = reader.text[reader.position:]
    if len(tail) >= 8 or "1" in tail:
        raise ValueError("payload longer than its records")
    return records, ts_bits


# STREAM GENERATOR

def make_stream(period, rng, start, count=RECORDS):
    jittered = rng.sample(range(count), round(JITTER_FRACTION * count))
    offset = [0] * count
    for index in jittered:
        offset[index] = rng.randint(1, JITTER_MAX) * rng.choice((-1, 1))
    records = []
    value = rng.getrandbits(32)
    for index in range(count):
        t = (start + index * period + offset[index]) & MASK
        value = (value + rng.randint(-300, 300)) & MASK
        records.append((t, value))
    return records, len(jittered)


def crosses_wrap(records):
    return any(b[0] < a[0] and a[0] - b[0] > 1 << 31 for a, b in zip(records, records[1:]))


def code_stream(records, frame_records):
    """Codes a stream from reset in frames and decodes every frame back."""
    state = TsState()
    ts_bits = 0
    frame_bits = []
    failures = 0
    for first in range(0, len(records), frame_records):
        chunk = records[first:first + frame_records]
        header, payload, bits = encode_frame(state, chunk)
        ts_bits += bits
        frame_bits.append(bits / len(chunk))
        try:
            decoded, decoded_bits = decode_frame(header, payload)
            if decoded != chunk or decoded_bits != bits:
                failures += 1
        except ValueError:
            failures += 1
    return {
        "bits": ts_bits / len(records),
        "worst_frame": max(frame_bits),
        "failures": failures,
        "frames": len(frame_bits),
        "wrap": crosses_wrap(records),
    }


def run_case(period, frame_records, stream_index):
    rng = random.Random(SEED * 1_000_003 + period * 1009 + frame_records * 31 + stream_index)

    # The first stream of each case starts so that it crosses the 32-bit wrap
    # halfway, the others start anywhere.
    if stream_index == 0:
        span = (RECORDS // 2) * period
        start = (-span - rng.randint(0, period)) & MASK
    else:
        start = rng.getrandbits(32)
    records, jitter_count = make_stream(period, rng, start)
    result = code_stream(records, frame_records)
    result["jitter"] = jitter_count
    return result


def run_population():
    """Short streams with periods spread evenly over the decades from 1 to
    10^6 ticks. Every fourth stream starts at a random point before the wrap
    that it reaches within its span."""
    rng = random.Random(SEED + 7)
    results = {f: [] for f in FRAME_RECORDS}
    jitter = 0
    for index in range(POPULATION):
        period = max(1, round(10 ** rng.uniform(0, 6)))
        if index % 4 == 0:
            start = (-rng.randint(1, POPULATION_RECORDS * period)) & MASK
        else:
            start = rng.getrandbits(32)
        records, jitter_count = make_stream(period, rng, start, POPULATION_RECORDS)
        jitter += jitter_count
        for frame_records in FRAME_RECORDS:
            result = code_stream(records, frame_records)
            result["period"] = period
            results[frame_records].append(result)
    return results, jitter / (POPULATION * POPULATION_RECORDS)


# REPORT

def grid(header, rows):
    widths = [max(len(str(r[c])) for r in [header] + rows) for c in range(len(header))]

    def line(char):
        return "+" + "+".join(char * (w + 2) for w in widths) + "+"

    def cells(row):
        return "|" + "|".join(f" {str(v):<{w}} " for v, w in zip(row, widths)) + "|"

    out = [line("-"), cells(header), line("=")]
    for row in rows:
        out += [cells(row), line("-")]
    return "\n".join(out)


def main():
    results = {}
    for period in PERIODS:
        for frame_records in FRAME_RECORDS:
            results[(period, frame_records)] = [
                run_case(period, frame_records, s) for s in range(STREAMS)
            ]

    header = ["period (ticks)"] + [f"{f} records" for f in FRAME_RECORDS]
    rows = []
    for period in PERIODS:
        row = [f"{period:,}"]
        for frame_records in FRAME_RECORDS:
            runs = results[(period, frame_records)]
            row.append(f"{sum(r['bits'] for r in runs) / len(runs):.3f}")
        rows.append(row)

    worst_stream = {f: max(r["bits"] for p in PERIODS for r in results[(p, f)])
                    for f in FRAME_RECORDS}
    rows.append(["worst stream"] + [f"{worst_stream[f]:.3f}" for f in FRAME_RECORDS])
    print(grid(header, rows))

    runs = [r for case in results.values() for r in case]
    maximum = max(r["bits"] for r in runs)
    worst_frame = max(r["worst_frame"] for r in runs)
    failures = sum(r["failures"] for r in runs)
    frames = sum(r["frames"] for r in runs)
    wraps = sum(r["wrap"] for r in runs)
    jitter = sum(r["jitter"] for r in runs) / (len(runs) * RECORDS)

    print()
    print(f"Streams: {len(runs)} of {RECORDS} records, {100 * jitter:.2f}% jittered by "
          f"1 to {JITTER_MAX} ticks, {wraps} crossing the 32-bit wrap.")
    print(f"Bits per timestamp: maximum {maximum:.3f} over streams "
          f"(target {TARGET}), worst single frame {worst_frame:.3f}.")
    print(f"Round trip: {frames - failures} of {frames} frames decoded exactly.")

    population, population_jitter = run_population()
    header = ["frame size", "mean", "worst stream", "period of worst", "streams above target"]
    rows = []
    for frame_records in FRAME_RECORDS:
        runs = population[frame_records]
        worst = max(runs, key=lambda r: r["bits"])
        rows.append([f"{frame_records} records",
                     f"{sum(r['bits'] for r in runs) / len(runs):.3f}",
                     f"{worst['bits']:.3f}",
                     f"{worst['period']:,}",
                     sum(r["bits"] > TARGET for r in runs)])
    short_runs = [r for runs in population.values() for r in runs]
    short_failures = sum(r["failures"] for r in short_runs)
    short_frames = sum(r["frames"] for r in short_runs)
    short_wraps = sum(r["wrap"] for r in population[FRAME_RECORDS[0]])
    short_maximum = max(r["bits"] for r in short_runs)

    print()
    print(grid(header, rows))
    print()
    print(f"Streams: {POPULATION} of {POPULATION_RECORDS} records at every frame size, periods "
          f"1 to 10^6 ticks, {100 * population_jitter:.2f}% jittered, "
          f"{short_wraps} crossing the 32-bit wrap.")
    print(f"Bits per timestamp: maximum {short_maximum:.3f} over streams (target {TARGET}).")
    print(f"Round trip: {short_frames - short_failures} of {short_frames} frames decoded exactly.")

    ok = (maximum <= TARGET and failures == 0 and wraps > 0
          and short_maximum <= TARGET and short_failures == 0 and short_wraps > 0)
    print("PASS" if ok else "FAIL")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
