#!/usr/bin/env python3
"""Cases for the UCI extractor and writer: classified grid beats of each code
block's range, with the expected LLR stream of every block and the expected
UCI output area of every job from the reference model."""

import math
import pathlib
import random
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent.parent / "model"))
from lymodel import uci  # noqa: E402

BEAT = 32
PAGE = 4096
BURST_MAX = 16
CH_MASK = 0x3F

# Byte classes of the walker, by the model's RE label and the hops of the
# counts that placed the RE (HARQ-ACK's first, then CSI part 1 or 2)
CLASS_CODE = {None: 0, (uci.ULSCH,): 1, (uci.ACK_ON_ULSCH, 0): 2, (uci.ACK, 0): 3, (uci.CSI1, 0): 4, (uci.CSI2, 0): 5,
              (uci.ACK_ON_CSI2, 0, 0): 6, (uci.ACK_ON_ULSCH, 1): 7, (uci.ACK, 1): 8, (uci.CSI1, 1): 9, (uci.CSI2, 1): 10,
              (uci.ACK_ON_CSI2, 0, 1): 11, (uci.ACK_ON_CSI2, 1, 0): 12, (uci.ACK_ON_CSI2, 1, 1): 13}
ULSCH_CODE = 1
# Codes whose bytes go to each region of the output area, in its order
REGIONS = ((2, 3, 6, 11), (7, 8, 12, 13), (4,), (9,), (5, 6, 12), (10, 11, 13))


def byte_codes(record, q, phase):
    """Class code of every byte of the grid's beats, the grid starting phase bytes into its first beat."""
    grid, _, owner = uci._placement(record)
    codes = [None] * phase
    for entry in uci.walk(record, q, [q * uci.ulsch_res(record)], grid):
        if entry.label == uci.ULSCH:
            key = (uci.ULSCH,)
        else:
            hops = owner[(entry.symbol, entry.re)]
            ack = hops.get("A" if record.small_ack else "R")
            if entry.label == uci.ACK_ON_CSI2:
                key = (entry.label, ack, hops["2"])
            elif entry.label in uci.ACK_LABELS:
                key = (entry.label, ack)
            else:
                key = (entry.label, hops[entry.label])
        codes += [CLASS_CODE[key]] * q
    return codes
UCI_LABELS = set(uci.ACK_LABELS) | {uci.CSI1} | set(uci.CSI2_LABELS)


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (width * index)
    return word


def hop_ranges(symbols, hopping):
    if hopping:
        return [(0, symbols // 2), (symbols // 2, symbols)]
    return [(0, symbols)]


def make_record(rng, shape):
    """A record that fits, from a shape: symbols, hopping, small_ack, RE range and UCI density."""
    for _ in range(1000):
        symbols = shape["symbols"]
        hopping = shape["hopping"]
        dmrs = 0
        for start, end in hop_ranges(symbols, hopping):
            first = start + rng.randint(0, max(0, min(2, end - start - 2)))
            dmrs |= 1 << first
            if end - first > 4 and rng.random() < 0.5:
                dmrs |= 1 << (first + 3)
        low, high = shape["res"]
        data_res = [rng.randint(low, high) for _ in range(symbols)] + [0] * (uci.SYMBOLS_MAX - symbols)
        for l in range(symbols):
            if dmrs >> l & 1:
                data_res[l] = max(1, data_res[l] // 2)
        record = uci.UciRecord(symbols, hopping, shape["small_ack"], dmrs, data_res, [0, 0], [0, 0], [0, 0], [0, 0], 0)
        density = shape["density"]
        for hop, (start, end) in enumerate(record.hops()):
            l1 = record.first_after_dmrs(start, end)
            from_l1 = 0 if l1 is None else sum(record.capable(l) for l in range(l1, end))
            total = sum(record.capable(l) for l in range(start, end))
            reserved = rng.randint(0, int(from_l1 * density))
            csi1 = rng.randint(0, int((total - reserved) * density))
            room = total - csi1 - (0 if record.small_ack else reserved)
            csi2 = rng.randint(int(room * density * shape.get("csi2_floor", 0.0)), int(room * density))
            record.reserved[hop] = reserved
            record.csi1[hop] = csi1
            record.csi2[hop] = csi2
            if record.small_ack:
                record.ack[hop] = rng.randint(reserved // 2, reserved)
        if uci.fits(record) and uci.ulsch_res(record) >= shape["blocks"]:
            return record
    raise RuntimeError("no record fits the shape")


def split(rng, total, parts):
    cuts = sorted(rng.sample(range(1, total), parts - 1)) if parts > 1 else []
    edges = [0] + cuts + [total]
    return [edges[i + 1] - edges[i] for i in range(parts)]


class Job:
    def __init__(self, rng, tag, q, shape, grid_addr, area_base, err_rate):
        self.tag = tag
        self.q = q
        self.record = make_record(rng, shape)
        record = self.record
        self.record.out_addr = area_base
        sizes = split(rng, uci.ulsch_res(record), shape["blocks"])
        self.es = [size * q for size in sizes]
        self.grid_addr = grid_addr
        phase = grid_addr % BEAT
        self.phase = phase
        size = q * record.grid_res()

        # Grid as loaded: memory bytes scaled and saturated by the UE's shift
        raw = bytes(rng.getrandbits(8) for _ in range(size))
        scaled = uci.load_grid(raw, rng.randint(0, 2)).astype(np.int32)

        flat = byte_codes(record, q, phase)
        ranges = uci.block_ranges(record, q, self.es, llr_addr=grid_addr)
        self.ranges = ranges

        # Read errors fall on (block, beat) reads, and each acts on the reading block's range only
        errors = set()
        for item in ranges:
            for beat in range((item.start + phase) // BEAT, (item.end - 1 + phase) // BEAT + 1):
                if rng.random() < err_rate:
                    errors.add((item.block, beat))
        result = uci.outcome(record, scaled, q, self.es, llr_addr=grid_addr, read_errors=sorted(errors))
        streams, out = result.streams, result.output

        # Output area and its regions, each class's hop-0 count then its hop-1 count
        sizes = [q * record.harq_res(h) for h in range(2)] + [q * record.csi1[h] for h in range(2)] + [q * record.csi2[h] for h in range(2)]
        t_uci = uci.output_bytes(record, q)
        assert len(out) == t_uci == sum(sizes)
        self.area = out
        self.base = area_base
        region_starts = [area_base + sum(sizes[:r]) for r in range(len(REGIONS))]
        self.limits = [start + size for start, size in zip(region_starts, sizes)]

        def before(offset):
            seen = flat[phase:phase + offset]
            return [sum(1 for code in seen if code in region) for region in REGIONS]

        self.blocks = []
        lost = False
        for item in ranges:
            first = (item.start + phase) // BEAT
            last = (item.end - 1 + phase) // BEAT
            starts = [region_starts[c] + before(item.start)[c] for c in range(len(REGIONS))]
            nexts = [region_starts[c] + before(item.end)[c] for c in range(len(REGIONS))]
            beats = []
            ulsch_err = False
            own_ulsch = set()
            for beat in range(first, last + 1):
                classes = []
                llrs = []
                for j in range(BEAT):
                    offset = beat * BEAT + j - phase
                    inside = item.start <= offset < item.end
                    code = flat[beat * BEAT + j] if inside else 0
                    classes.append(code)
                    llrs.append(int(scaled[offset]) if 0 <= offset < size else rng.randint(-31, 31))
                    if code == ULSCH_CODE:
                        own_ulsch.add(beat)
                error = (item.block, beat) in errors
                if error and any(code == ULSCH_CODE for code in classes):
                    ulsch_err = True
                if error and any(code not in (0, 1) for code in classes):
                    lost = True
                beats.append({"llr": llrs, "class": classes, "error": int(error), "beat": beat})
            assert own_ulsch == item.ulsch_beats, "the model's UL-SCH beats differ from the labels"
            assert ulsch_err == (item.block in result.failed), "the model's failed blocks differ from the labels"

            # Bursts of up to 16 memory beats inside 4 KB, each with its reservation
            base_beat = grid_addr // BEAT
            count = 0
            for index, beat in enumerate(beats):
                count += 1
                address = (base_beat + beat["beat"]) * BEAT
                end_here = index == len(beats) - 1 or count == BURST_MAX or (address + BEAT) % PAGE == 0
                beat["burst_end"] = int(end_here)
                beat["last"] = int(index == len(beats) - 1)
                if end_here:
                    burst = beats[index - count + 1:index + 1]
                    credit = 0
                    for region in REGIONS:
                        n = sum(1 for b in burst for code in b["class"] if code in region)
                        credit += math.ceil(n / BEAT) + 1
                    beat["credit"] = credit
                    count = 0
                else:
                    beat["credit"] = 0
            stream = [int(v) for v in streams[item.block]]
            assert len(stream) == self.es[item.block]
            self.blocks.append({"starts": starts, "nexts": nexts, "beats": beats, "llrs": stream, "err": int(ulsch_err)})

        # Read errors alone make the job's UCI incomplete here
        assert lost == (not result.complete), "the model's UCI complete differs from the labels"
        self.lost = lost

    def punctured(self):
        return sum(1 for symbol in uci.place(self.record) for label in symbol if label == uci.ACK_ON_CSI2)

    def inner_boundaries(self):
        """Code-block boundaries that fall inside a beat."""
        return sum(1 for item in self.ranges[1:] if (item.start + self.phase) % BEAT)


class Writer:
    def __init__(self):
        self.lines = []

    def section(self, knobs, jobs, order):
        self.lines.append("section " + " ".join(str(knobs[k]) for k in
                                                ("lat_min", "lat_max", "ready_pct", "resp_gap_pct", "wr_err_permille",
                                                 "out_ready_pct", "in_gap_pct", "stall", "reset_at")))
        for job in jobs:
            self.lines.append(f"job {job.tag:x} {job.base:x} {job.limits[-1]:x} " + " ".join(f"{limit:x}" for limit in job.limits) +
                              f" {int(job.lost)}")
            words = [pack(job.area[i:i + BEAT], 8) for i in range(0, len(job.area), BEAT)]
            self.lines.append(f"area {len(job.area):x} {len(words):x}")
            self.lines += [f"{word:064x}" for word in words]
        for job, index in order:
            block = job.blocks[index]
            llr_words = [pack(block["llrs"][i:i + BEAT], 6) for i in range(0, len(block["llrs"]), BEAT)]
            self.lines.append(f"block {job.tag:x} " + " ".join(f"{a:x}" for a in block["starts"] + block["nexts"]) +
                              f" {len(block['beats']):x} {len(llr_words):x} {len(block['llrs']):x} {block['err']:x}")
            for beat in block["beats"]:
                self.lines.append(f"beat {pack(beat['llr'], 6):048x} {pack(beat['class'], 4):032x} {beat['error']} "
                                  f"{beat['last']} {beat['burst_end']} {beat['credit']:x}")
            self.lines += [f"llr {word:048x}" for word in llr_words]
        self.lines.append("end")


def knobs(**changes):
    values = {"lat_min": 0, "lat_max": 60, "ready_pct": 80, "resp_gap_pct": 10, "wr_err_permille": 0,
              "out_ready_pct": 80, "in_gap_pct": 10, "stall": 0, "reset_at": 0}
    values.update(changes)
    return values


def shape(**changes):
    values = {"symbols": 6, "hopping": False, "small_ack": False, "res": (8, 40), "density": 0.3, "blocks": 3}
    values.update(changes)
    return values


def main():
    out_dir, build = pathlib.Path(sys.argv[1]), sys.argv[2]
    rng = random.Random(20261221 + (1 if build == "small" else 0))
    out = Writer()
    tag = 0
    area = 0x40_0000_0000
    grid = 0x20_0000_0000

    def job(q, job_shape, err_rate=0.0, grid_phase=None, area_offset=0):
        nonlocal tag, area, grid
        phase = rng.randrange(BEAT) if grid_phase is None else grid_phase
        made = Job(rng, tag % 128, q, job_shape, grid + phase, area + area_offset, err_rate)
        tag += 1
        area += 0x10_0000
        grid += 0x10_0000
        return made

    def in_order(jobs):
        return [(j, i) for j in jobs for i in range(len(j.blocks))]

    def interleaved(jobs):
        order = []
        for index in range(max(len(j.blocks) for j in jobs)):
            order += [(j, index) for j in jobs if index < len(j.blocks)]
        return order

    # Every Q of the list, one job each, with and without the small HARQ-ACK
    for q in (1, 2, 3, 6, 18, 24, 32):
        jobs = [job(q, shape(small_ack=False, symbols=rng.randint(4, 10))),
                job(q, shape(small_ack=True, hopping=True, symbols=rng.randint(4, 12)))]
        out.section(knobs(), jobs, in_order(jobs))

    # CSI part 2 punctured by HARQ-ACK, with the grid and area edges unaligned
    jobs = []
    while len(jobs) < 2:
        made = job(rng.choice((2, 6, 18)), shape(small_ack=True, density=0.6, csi2_floor=0.8, symbols=5, res=(10, 24)),
                   area_offset=0)
        if made.punctured():
            jobs.append(made)
    out.section(knobs(), jobs, interleaved(jobs))

    # Code-block boundaries inside beats, many short blocks, two jobs interleaved
    jobs = []
    while len(jobs) < 2:
        made = job(rng.choice((3, 6, 24)), shape(blocks=8, symbols=8, res=(10, 30), density=0.4))
        if made.inner_boundaries() >= 3:
            jobs.append(made)
    out.section(knobs(out_ready_pct=50), jobs, interleaved(jobs))

    # An area that runs over a 4 KB page
    jobs = [job(32, shape(symbols=12, res=(30, 60), density=0.5, blocks=4), grid_phase=7, area_offset=PAGE - 3 * BEAT)]
    out.section(knobs(), jobs, in_order(jobs))

    # Read errors on some reads and write errors on some bursts
    jobs = [job(q, shape(small_ack=q % 2 == 0, density=0.5), err_rate=0.15) for q in (2, 6, 24)]
    out.section(knobs(wr_err_permille=150), jobs, interleaved(jobs))

    # Dense UCI, slow writes and a busy W channel: the buffer fills and the
    # reservations hold the input back
    jobs = [job(q, shape(symbols=8, res=(40, 80), density=0.9, blocks=2)) for q in (18, 32)]
    out.section(knobs(lat_min=300, lat_max=600, ready_pct=40, stall=1), jobs, interleaved(jobs))

    # Pace with fast memory and no backpressure, UCI near 15% of the REs
    jobs = [job(q, shape(symbols=12, res=(100, 200), density=0.08, blocks=2)) for q in (2, 18)]
    out.section(knobs(lat_max=20, ready_pct=100, resp_gap_pct=0, out_ready_pct=100, in_gap_pct=0), jobs, in_order(jobs))

    # Reset while beats go in and bursts are out, then the next section from
    # the first cycle after it
    jobs = [job(q, shape(symbols=8, res=(40, 80), density=0.6, blocks=3)) for q in (6, 24)]
    out.section(knobs(lat_min=100, lat_max=300, reset_at=400), jobs, interleaved(jobs))

    # Random mix with backpressure everywhere
    jobs = [job(rng.choice((1, 2, 3, 4, 6, 8, 12, 16, 18, 24, 32)),
                shape(small_ack=rng.random() < 0.5, hopping=rng.random() < 0.5, symbols=rng.randint(2, 14),
                      density=rng.uniform(0.1, 0.7), blocks=rng.randint(1, 5)), err_rate=0.05) for _ in range(4)]
    out.section(knobs(ready_pct=60, out_ready_pct=60, in_gap_pct=30, wr_err_permille=30), jobs, interleaved(jobs))

    (out_dir / "uci_out_cases.txt").write_text("\n".join(out.lines) + "\n")


if __name__ == "__main__":
    main()
