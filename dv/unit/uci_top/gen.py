#!/usr/bin/env python3
"""Cases of the ly_uci unit test, drawn from the reference model."""

import pathlib
import random
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent.parent / "model"))
from lymodel import uci  # noqa: E402

BEAT = 32
PAGE = 4096
E_MAX = 65535
TAGS = 32
UES = 16

# Bytes of the output area: checked exactly once, may be written, never written
MUST, MAY, NEVER = 0, 1, 2

# Layers and Qm of each NL*Qm
SPLITS = {1: (1, 1), 2: (1, 2), 3: (3, 1), 4: (1, 4), 6: (1, 6), 8: (1, 8), 12: (2, 6), 16: (2, 8), 18: (3, 6),
          24: (3, 8), 32: (4, 8)}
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


def draw_record(rng, shape):
    """A record that fits: symbols, hopping, small HARQ-ACK, RE range, UCI density and the classes in use."""
    symbols = shape["symbols"]
    hopping = shape["hopping"]
    classes = shape["classes"]
    for _ in range(2000):
        dmrs = 0
        for start, end in hop_ranges(symbols, hopping):
            first = start + rng.randint(0, max(0, min(2, end - start - 2)))
            dmrs |= 1 << first
            if shape["dmrs2"] and end - first > 3:
                dmrs |= 1 << (first + rng.randint(2, min(4, end - first - 1)))
        low, high = shape["res"]
        data_res = [rng.randint(low, high) for _ in range(symbols)] + [0] * (uci.SYMBOLS_MAX - symbols)
        for l in range(symbols):
            if dmrs >> l & 1:
                data_res[l] = rng.randint(1, max(1, data_res[l] // 2))
        record = uci.UciRecord(symbols, hopping, shape["small_ack"], dmrs, data_res, [0, 0], [0, 0], [0, 0], [0, 0], 0)
        density = shape["density"]
        for hop, (start, end) in enumerate(record.hops()):
            l1 = record.first_after_dmrs(start, end)
            from_l1 = 0 if l1 is None else sum(record.capable(l) for l in range(l1, end))
            total = sum(record.capable(l) for l in range(start, end))
            reserved = rng.randint(1, max(1, int(from_l1 * density))) if "R" in classes and from_l1 else 0
            csi1 = rng.randint(1, max(1, int((total - reserved) * density))) if "1" in classes else 0
            room = total - csi1 - (0 if record.small_ack else reserved)
            csi2 = rng.randint(1, max(1, int(room * density))) if "2" in classes and room > 0 else 0
            record.reserved[hop] = reserved
            record.csi1[hop] = csi1
            record.csi2[hop] = csi2
            if record.small_ack and reserved:
                record.ack[hop] = rng.randint(max(1, reserved // 2), reserved)
        fits = uci.fits(record)
        if fits and uci.ulsch_res(record) >= shape["blocks"] and record.uci_res() > 0:
            return record
    raise RuntimeError("no record fits the shape")


def split(rng, total, parts, q):
    """UL-SCH REs of each code block, every E at most E_MAX."""
    for _ in range(1000):
        cuts = sorted(rng.sample(range(1, total), parts - 1)) if parts > 1 else []
        edges = [0] + cuts + [total]
        sizes = [edges[i + 1] - edges[i] for i in range(parts)]
        if max(sizes) * q <= E_MAX:
            return sizes
    raise RuntimeError("no split keeps E in range")


class UciJob:
    def __init__(self, rng, tag, ue, q, record, blocks, llr_addr, out_addr):
        self.uci = True
        self.tag, self.ue, self.q = tag, ue, q
        self.layers, self.qm = SPLITS[q]
        self.record = record
        record.out_addr = out_addr
        self.llr_addr, self.out_addr = llr_addr, out_addr
        self.sizes = split(rng, uci.ulsch_res(record), blocks, q)
        self.es = [size * q for size in self.sizes]
        self.phase = llr_addr % BEAT
        size = q * record.grid_res()
        self.grid_beats = (self.phase + size + BEAT - 1) // BEAT

        # Memory beats as the loader returns them, scaled to 6 bits. The bytes
        # around the grid hold LLRs too.
        self.memory = np.array([rng.randint(-31, 31) for _ in range(self.grid_beats * BEAT)], dtype=np.int32)
        self.grid = self.memory[self.phase:self.phase + size]
        self.ranges = uci.block_ranges(record, q, self.es, llr_addr)
        self.entries = uci.walk(record, q, self.es)
        self.errors = set()
        self.abort = None
        self.write_error = False

    def labels(self):
        return uci.place(self.record)

    def finish(self):
        """Expected streams, area, failed blocks and UCI complete with the job's read errors and stop."""
        unloaded = () if self.abort is None else tuple(range(self.abort[0], len(self.es)))
        result = uci.outcome(self.record, self.grid, self.q, self.es, self.llr_addr, sorted(self.errors), unloaded=unloaded)
        self.streams = result.streams
        self.clean = uci.extract(self.record, self.grid, self.q, self.es)[0]
        self.area = result.output
        self.failed = result.failed
        self.complete = result.complete
        owners = uci.output_owners(self.record, self.q, self.es, self.llr_addr)
        kinds = []
        for owner in owners:
            kind = MUST
            if self.abort is not None and owner == self.abort[0]:
                kind = MAY
            elif self.abort is not None and owner > self.abort[0]:
                kind = NEVER
            kinds += [kind] * self.q
        self.spans = []
        for index, kind in enumerate(kinds):
            if self.spans and self.spans[-1][2] == kind and self.spans[-1][1] == index:
                self.spans[-1][1] = index + 1
            else:
                self.spans.append([index, index + 1, kind])
        assert len(kinds) == len(self.area) == uci.output_bytes(self.record, self.q)


class PlainJob:
    """A job without UCI: each block's beats as the loader sends them today."""

    def __init__(self, rng, tag, ue, q, blocks, err_rate=0.0):
        self.uci = False
        self.tag, self.ue, self.q = tag, ue, q
        self.layers, self.qm = SPLITS[q]
        self.es = [rng.randint(200, 3000) // q * q for _ in range(blocks)]
        self.llr_addr = 0x30_0000_0000 + rng.randrange(0, 1 << 20) * BEAT
        self.beats = []
        for e in self.es:
            words = (e + BEAT - 1) // BEAT
            err = rng.random() < err_rate
            beats = []
            for index in range(words):
                count = min(BEAT, e - BEAT * index)
                values = [rng.randint(-31, 31) if j < count else 0 for j in range(BEAT)]
                last = index == words - 1
                beats.append((pack(values, 6), count, int(index == 0), int(last), int(err and last)))
            self.beats.append(beats)


class Section:
    def __init__(self, name, alone=False, **knobs):
        self.name = name
        self.alone = alone
        self.knobs = {"lat_min": 2, "lat_max": 40, "fetch_pct": 80, "in_gap_pct": 10, "out_pct": 80, "aw_pct": 70,
                      "w_pct": 80, "b_lat": 30, "wr_err_permille": 0, "slots": 16, "rate": 0, "wr_err_want": 0}
        self.knobs.update(knobs)
        self.jobs = []
        self.order = []


class Writer:
    def __init__(self):
        self.lines = []

    def section(self, section):
        keys = ("lat_min", "lat_max", "fetch_pct", "in_gap_pct", "out_pct", "aw_pct", "w_pct", "b_lat", "wr_err_permille",
                "slots", "rate", "wr_err_want")
        self.lines.append(f"section {section.name} {int(section.alone)} " + " ".join(str(section.knobs[k]) for k in keys))
        for index, job in enumerate(section.jobs):
            head = f"job {index} {job.tag} {job.ue} {int(job.uci)} {job.layers} {job.qm} {len(job.es)} {job.llr_addr:x}"
            if not job.uci:
                self.lines.append(head + " 0 0 0 0 0")
                continue
            job.finish()
            self.lines.append(head + f" {job.out_addr:x} {len(job.area):x} {int(job.complete)} {job.grid_beats:x} {len(job.spans):x}")
            self.lines.append("rec " + " ".join(f"{word:08x}" for word in np.frombuffer(uci.pack_record(job.record), dtype="<u4")))
            for beat in range(job.grid_beats):
                self.lines.append(f"g {pack(job.memory[beat * BEAT:(beat + 1) * BEAT], 6):048x}")
            for offset in range(0, len(job.area), BEAT):
                self.lines.append(f"a {pack(job.area[offset:offset + BEAT], 8):064x}")
            for first, end, kind in job.spans:
                self.lines.append(f"s {first:x} {end:x} {kind}")
        for job_index, block, reload in section.order:
            job = section.jobs[job_index]
            e = job.es[block]
            if not job.uci:
                self.lines.append(f"blk {job_index} {block} {e:x} 0 0 0 0 0 {len(job.beats[block]):x} 0 0 0")
                for llr, count, first, last, err in job.beats[block]:
                    self.lines.append(f"p {llr:048x} {count:x} {first} {last} {err}")
                continue
            item = job.ranges[block]
            if reload:
                fetch = sorted(item.ulsch_beats)
                errors = []
                stream = job.clean[block]
                err = 0
            else:
                fetch = list(item.beats)
                errors = sorted(beat for b, beat in job.errors if b == block)
                stream = job.streams[block]
                err = int(block in job.failed)
            stopped = job.abort is not None and job.abort[0] == block and not reload
            abort = job.abort[1] if stopped else 0
            drop = job.abort[2] if abort else 0
            withdrawn = int(stopped and abort == 0)
            words = (e + BEAT - 1) // BEAT
            self.lines.append(f"blk {job_index} {block} {e:x} {reload} {err} {abort:x} {drop} {item.start:x} {words:x} "
                              f"{len(fetch):x} {len(errors):x} {withdrawn}")
            self.lines.append("f " + " ".join(f"{beat:x}" for beat in fetch))
            self.lines.append("r " + " ".join(f"{beat:x}" for beat in errors))
            for index in range(words):
                self.lines.append(f"l {pack(stream[index * BEAT:(index + 1) * BEAT], 6):048x}")
        self.lines.append("end")


def commands(job, block):
    """Fetch commands of a fresh block: runs of up to 16 beats inside 4 KB."""
    count = 0
    run = 0
    base = job.llr_addr // BEAT
    for beat in job.ranges[block].beats:
        run += 1
        if run == 16 or (base + beat + 1) * BEAT % PAGE == 0 or beat == job.ranges[block].beats[-1]:
            count += 1
            run = 0
    return count


def main():
    out_dir, build = pathlib.Path(sys.argv[1]), sys.argv[2]
    base = int(sys.argv[3]) if len(sys.argv) > 3 else 20261222 + (1 if build == "small" else 0)
    rng = random.Random(base)
    out = Writer()
    state = {"tag": 0, "grid": 0x10_0000_0000, "area": 0x20_0000_0000}

    def shape(**changes):
        values = {"symbols": 8, "hopping": False, "small_ack": False, "res": (8, 40), "density": 0.3, "blocks": 3,
                  "classes": "R12", "dmrs2": False}
        values.update(changes)
        return values

    def uci_job(q, job_shape, ue, test=None, tries=400):
        for _ in range(tries):
            record = draw_record(rng, job_shape)
            tag = state["tag"] % TAGS
            llr_addr = state["grid"] + rng.randrange(BEAT)
            out_addr = state["area"] + rng.randrange(0, 64) * BEAT
            job = UciJob(rng, tag, ue, q, record, job_shape["blocks"], llr_addr, out_addr)
            if test is None or test(job):
                state["tag"] += 1
                state["grid"] += 0x10_0000
                state["area"] += 0x10_0000
                return job
        raise RuntimeError(f"no job of Q {q} passes its test")

    def plain_job(q, ue, blocks, err_rate=0.0):
        job = PlainJob(rng, state["tag"] % TAGS, ue, q, blocks, err_rate)
        state["tag"] += 1
        return job

    # Each section draws from its own seed, so that a new section leaves the others as they were
    def begin(name, **knobs):
        rng.seed(f"{base}-{name}")
        return Section(name, **knobs)

    def in_order(section):
        for index, job in enumerate(section.jobs):
            section.order += [(index, block, 0) for block in range(len(job.es))]

    def interleaved(section):
        for block in range(max(len(job.es) for job in section.jobs)):
            section.order += [(index, block, 0) for index, job in enumerate(section.jobs) if block < len(job.es)]

    def has_labels(*wanted):
        return lambda job: all(any(label == want for symbol in job.labels() for label in symbol) for want in wanted)

    # Each class alone: HARQ-ACK placed directly, CSI part 1, CSI part 2, and
    # the reserved set with HARQ-ACK inside it
    section = begin("classes_alone")
    section.jobs = [uci_job(2, shape(classes="R"), 0), uci_job(6, shape(classes="1"), 1),
                    uci_job(4, shape(classes="2"), 2), uci_job(2, shape(classes="R", small_ack=True), 3)]
    interleaved(section)
    out.section(section)

    # Every class together at each NL*Qm, with and without hopping
    for name, qs in (("together_a", (1, 2, 6)), ("together_b", (18, 24, 32))):
        section = begin(name)
        for ue, q in enumerate(qs):
            res = (8, 40) if q < 18 else (4, 16)
            section.jobs.append(uci_job(q, shape(res=res, hopping=ue % 2 == 1, small_ack=ue == 2, symbols=rng.randint(4, 14)), ue))
        interleaved(section)
        out.section(section)

    # Small HARQ-ACK whose reserved REs puncture UL-SCH and CSI part 2, with
    # two DMRS groups and, in one job, hopping
    section = begin("punctured")
    section.jobs = [uci_job(q, shape(small_ack=True, density=0.5, symbols=10, res=(10, 30), dmrs2=True, hopping=ue == 1), ue,
                            test=has_labels(uci.ACK_ON_ULSCH, uci.ACK_ON_CSI2)) for ue, q in enumerate((2, 6, 18))]
    interleaved(section)
    out.section(section)

    # A class that ends exactly at a symbol's end, and a class with one RE in
    # its last symbol
    def ends_at_symbol_end(job):
        last = {}
        for entry in job.entries:
            if entry.label in UCI_LABELS:
                last[entry.label] = entry
        return any(entry.re == job.record.data_res[entry.symbol] - 1 for entry in last.values())

    def one_in_last(job):
        for hop in uci.place_counts(job.record):
            for name in uci.CLASSES:
                used = [plan for plan in hop if plan.counts[name][0]]
                if len(used) > 1 and used[-1].counts[name][0] == 1:
                    return True
        return False

    section = begin("symbol_ends")
    section.jobs = [uci_job(2, shape(density=0.9, res=(4, 12), symbols=6), 0, test=ends_at_symbol_end),
                    uci_job(6, shape(density=0.6, res=(6, 20), symbols=8), 1, test=one_in_last),
                    uci_job(1, shape(density=0.4, res=(20, 60), symbols=5, dmrs2=True), 2, test=ends_at_symbol_end)]
    interleaved(section)
    out.section(section)

    # Code-block boundaries in a symbol with UCI, right before a UCI RE, and
    # UCI after the last UL-SCH RE
    def boundary_on_uci(job):
        found = False
        for item in job.ranges[:-1]:
            following = next(entry for entry in job.entries if entry.offset == item.end)
            symbol = job.labels()[following.symbol]
            if following.label in UCI_LABELS and any(label in uci.BLOCK_LABELS for label in symbol):
                found = True
        return found

    def trailing_uci(job):
        last_ulsch = max(index for index, entry in enumerate(job.entries) if entry.label in uci.BLOCK_LABELS)
        return any(entry.label in UCI_LABELS for entry in job.entries[last_ulsch + 1:])

    section = begin("boundaries")
    section.jobs = [uci_job(q, shape(blocks=6, density=0.5, res=(6, 24), symbols=rng.randint(6, 12)), ue, test=boundary_on_uci)
                    for ue, q in enumerate((3, 8, 24))]
    section.jobs += [uci_job(q, shape(blocks=2, density=1.0, res=(4, 12), symbols=4, classes="12"), ue, test=trailing_uci)
                     for ue, q in ((3, 2), (4, 12))]
    interleaved(section)
    out.section(section)

    # Blocks without UCI between UCI blocks pass through unchanged
    section = begin("pass_between")
    section.jobs = [uci_job(6, shape(blocks=4), 0), plain_job(6, 1, 3, err_rate=0.3), uci_job(2, shape(blocks=3, hopping=True), 2),
                    plain_job(2, 3, 2)]
    interleaved(section)
    out.section(section)

    def punctured_only(job):
        """Block 0 has a beat whose own REs carry no UL-SCH LLR but UL-SCH punctured by HARQ-ACK."""
        labels = uci.beat_labels(job.record, job.q, job.phase)
        item = job.ranges[0]
        for beat in item.uci_only_beats:
            own = [labels[beat][j] for j in range(BEAT) if item.start <= beat * BEAT + j - job.phase < item.end]
            if uci.ACK_ON_ULSCH in own:
                return True
        return False

    # Back-to-back jobs of one UE, the second with a single block, beside another UE
    section = begin("same_ue")
    section.jobs = [uci_job(6, shape(blocks=3), 0), uci_job(2, shape(blocks=1, hopping=True), 0), uci_job(4, shape(blocks=2), 1),
                    uci_job(12, shape(blocks=2, small_ack=True, res=(6, 20)), 0)]
    section.order = [(0, 0, 0), (2, 0, 0), (0, 1, 0), (2, 1, 0), (0, 2, 0), (1, 0, 0), (3, 0, 0), (3, 1, 0)]
    out.section(section)

    # Reloads from the start cursor: block 1 after block 2, and block 0 of a
    # job with punctured UL-SCH after its last block. The sections marked alone
    # run as cases of their own (the cases file), and the whole run leaves them out.
    section = begin("reload", alone=True)
    section.jobs = [uci_job(6, shape(blocks=4, density=0.5, res=(20, 40)), 0),
                    uci_job(18, shape(blocks=3, small_ack=True, res=(6, 16), density=0.5), 1, test=punctured_only)]
    section.order = [(0, 0, 0), (1, 0, 0), (0, 1, 0), (1, 1, 0), (0, 2, 0), (0, 1, 1), (1, 2, 0), (0, 3, 0), (1, 0, 1)]
    out.section(section)

    # Reloads of jobs without punctured UL-SCH, in the whole run
    section = begin("reload_plain")
    section.jobs = [uci_job(q, shape(blocks=4, density=0.4, res=(10, 40), hopping=ue == 1), ue) for ue, q in enumerate((2, 24, 1))]
    section.order = [(0, 0, 0), (1, 0, 0), (2, 0, 0), (0, 1, 0), (1, 1, 0), (0, 0, 1), (2, 1, 0), (0, 2, 0), (1, 2, 0), (1, 0, 1),
                     (2, 2, 0), (0, 3, 0), (2, 1, 1), (1, 3, 0), (0, 3, 1), (2, 3, 0)]
    out.section(section)

    # Read errors on a UCI-only beat, a beat of UL-SCH and UCI, the trailing UCI
    # and a beat of UL-SCH alone
    def pick(job, kind):
        ranges = job.ranges
        labels = uci.beat_labels(job.record, job.q, job.phase)
        for item in ranges:
            for beat in sorted(item.beats):
                own = [labels[beat][j] for j in range(BEAT) if item.start <= beat * BEAT + j - job.phase < item.end]
                has_ulsch = uci.ULSCH in own
                has_uci = any(label in UCI_LABELS for label in own)
                last_block = item.block == len(ranges) - 1
                tail = last_block and all(entry.label not in uci.BLOCK_LABELS for entry in job.entries
                                          if entry.offset >= (beat * BEAT - job.phase))
                if kind == "uci_only" and has_uci and not has_ulsch and not tail:
                    return item.block, beat
                if kind == "mixed" and has_uci and has_ulsch:
                    return item.block, beat
                if kind == "tail" and has_uci and tail:
                    return item.block, beat
                if kind == "ulsch" and has_ulsch and not has_uci:
                    return item.block, beat
        return None

    section = begin("read_errors", alone=True)
    for ue, kind in enumerate(("uci_only", "mixed", "tail", "ulsch")):
        test = (lambda k: lambda job: pick(job, k) is not None and (k != "tail" or trailing_uci(job)))(kind)
        if kind == "tail":
            job_shape = shape(blocks=2, density=1.0, res=(4, 12), symbols=4, classes="12")
        else:
            job_shape = shape(density=0.8, res=(6, 20), blocks=3)
        job = uci_job(rng.choice((2, 4, 6)), job_shape, ue, test=test)
        job.errors.add(pick(job, kind))
        section.jobs.append(job)
    interleaved(section)
    out.section(section)

    # Write errors on a random share of the bursts
    section = begin("write_errors", wr_err_permille=300, wr_err_want=1)
    section.jobs = [uci_job(q, shape(density=0.5, res=(10, 30)), ue) for ue, q in enumerate((6, 18))]
    interleaved(section)
    out.section(section)

    # A deadline stop in mid-block, with the block's returned beats dropped
    # or sent, beside a job that goes on
    section = begin("deadline", alone=True)
    for ue, drop in ((0, 1), (1, 0)):
        job = uci_job(rng.choice((6, 8, 18)), shape(blocks=3, res=(60, 120), density=0.2, symbols=12, hopping=True), ue,
                      test=lambda job: commands(job, 1) >= 4 and {1, 2} <= set(uci.output_owners(job.record, job.q, job.es, job.llr_addr)))
        job.abort = (1, rng.randint(1, commands(job, 1) - 2), drop)
        section.jobs.append(job)
    section.jobs.append(uci_job(2, shape(blocks=3), 2))
    section.order = [(0, 0, 0), (1, 0, 0), (2, 0, 0), (0, 1, 0), (1, 1, 0), (2, 1, 0), (2, 2, 0)]
    out.section(section)

    # The same stop with no other block waiting behind it
    section = begin("deadline_single", alone=True)
    job = uci_job(6, shape(blocks=3, res=(60, 120), density=0.2, symbols=12, hopping=True), 0,
                  test=lambda job: commands(job, 1) >= 4 and {1, 2} <= set(uci.output_owners(job.record, job.q, job.es, job.llr_addr)))
    job.abort = (1, 2, 0)
    section.jobs = [job]
    section.order = [(0, 0, 0), (0, 1, 0)]
    out.section(section)

    # Deadline stops that come before the walker takes the block's request, so
    # that the LLR fetch withdraws it and sends the block's tail with cb.uci
    # clear: on a job's second block with nothing else held, on a first block,
    # and on a second block behind a long block of another UE, while a third
    # UE's block can be taken (with three staging buffers)
    section = begin("withdrawn", alone=True, out_pct=30)
    for ue in range(5):
        section.jobs.append(uci_job(rng.choice((2, 6, 8)), shape(blocks=3, res=(30, 60), density=0.2), ue))
    section.jobs[3] = uci_job(8, shape(blocks=3, res=(150, 200), density=0.2), 3)
    section.jobs[0].abort = (1, 0, 0)
    section.jobs[1].abort = (0, 0, 0)
    section.jobs[2].abort = (1, 0, 0)
    section.order = [(0, 0, 0), (0, 1, 0), (1, 0, 0), (3, 0, 0), (2, 0, 0), (3, 1, 0), (2, 1, 0), (4, 0, 0), (3, 2, 0),
                     (4, 1, 0), (4, 2, 0)]
    out.section(section)

    # Random stops and reloads among random jobs
    section = begin("stops_mix", alone=True, fetch_pct=70, in_gap_pct=20, out_pct=70, lat_max=150)
    for ue in range(4):
        q = rng.choice(tuple(SPLITS))
        job = uci_job(q, shape(small_ack=rng.random() < 0.5, hopping=rng.random() < 0.5, symbols=rng.randint(6, 14), density=rng.uniform(0.1, 0.5),
                               blocks=rng.randint(2, 5), res=(20, 80) if q < 16 else (8, 30)), ue)
        section.jobs.append(job)
    stopped = rng.randrange(4)
    for index, job in enumerate(section.jobs):
        blocks = len(job.es)
        if index == stopped or index == (stopped + 2) % 4:
            candidates = [block for block in range(blocks) if commands(job, block) >= 3]
            if candidates:
                block = rng.choice(candidates)
                job.abort = (block, rng.randint(1, commands(job, block) - 2), rng.randint(0, 1))
    for block in range(5):
        for index, job in enumerate(section.jobs):
            last = job.abort[0] if job.abort else len(job.es) - 1
            if block <= last:
                section.order.append((index, block, 0))
                if job.abort is None and block >= 1 and rng.random() < 0.5:
                    section.order.append((index, rng.randrange(block), 1))
    out.section(section)

    # Jobs without UCI at full rate, no gaps and no backpressure
    section = begin("pass_rate", in_gap_pct=0, out_pct=100, fetch_pct=100, lat_min=2, lat_max=2, rate=1)
    section.jobs = [plain_job(2, 0, 4), plain_job(6, 1, 4)]
    interleaved(section)
    out.section(section)

    # Wide grids of 14 symbols with sparse UCI and long memory latency
    section = begin("wide", lat_min=20, lat_max=200, b_lat=100)
    section.jobs = [uci_job(2, shape(symbols=14, res=(600, 1200), density=0.06, blocks=8, dmrs2=True), 0),
                    uci_job(8, shape(symbols=14, res=(200, 400), density=0.06, blocks=6, hopping=True, small_ack=True), 1)]
    interleaved(section)
    out.section(section)

    # Dense UCI written into a slow memory
    section = begin("slow_writes", aw_pct=15, w_pct=20, b_lat=400)
    section.jobs = [uci_job(q, shape(symbols=10, res=(30, 60), density=0.9, blocks=2), ue) for ue, q in enumerate((32, 18))]
    interleaved(section)
    out.section(section)

    # Blocks of three UEs back to back on the loader's side
    section = begin("back_to_back", lat_min=1, lat_max=1, fetch_pct=100, in_gap_pct=0, out_pct=100)
    section.jobs = [uci_job(q, shape(blocks=3, res=(8, 24)), ue) for ue, q in enumerate((2, 6, 4))] + [plain_job(2, 3, 2)]
    interleaved(section)
    out.section(section)

    # Rate recovery taking one beat in ten
    section = begin("slow_out", out_pct=10, fetch_pct=100, in_gap_pct=0)
    section.jobs = [uci_job(6, shape(blocks=3, res=(20, 40)), 0), plain_job(2, 1, 2), uci_job(24, shape(blocks=2, res=(6, 16)), 2)]
    interleaved(section)
    out.section(section)

    # Random mixes with backpressure everywhere and some read errors
    for draw in range(6):
        section = begin(f"mix_{draw}", fetch_pct=60, in_gap_pct=30, out_pct=60, aw_pct=50, w_pct=60, b_lat=80, lat_max=120,
                          wr_err_permille=10 * (draw % 3))
        for ue in range(4):
            q = rng.choice(tuple(SPLITS))
            job = uci_job(q, shape(small_ack=rng.random() < 0.5, hopping=rng.random() < 0.5, symbols=rng.randint(4, 14),
                                   density=rng.uniform(0.1, 0.7), blocks=rng.randint(1, 5), dmrs2=rng.random() < 0.5,
                                   res=(4, 40) if q < 16 else (2, 16), classes=rng.choice(("R12", "R12", "R1", "12", "R2"))), ue)
            for item in job.ranges:
                for beat in item.beats:
                    if rng.random() < 0.02:
                        job.errors.add((item.block, beat))
            section.jobs.append(job)
        section.jobs.append(plain_job(4, 4, 2, err_rate=0.2))
        interleaved(section)
        out.section(section)

    # Counts that pass the hop boundary: the worked example of the interface
    # text, where the output order is also the grid order, then spills of class
    # R, CSI part 2 and HARQ-ACK over the reserved set and odd N, where a class's
    # hop-1 REs come ahead of some of its hop-0 REs in the grid
    def spill_job(q, ue, symbols, dmrs, data_res, small_ack, counts, blocks):
        record = uci.UciRecord(symbols, True, small_ack, sum(1 << l for l in dmrs), data_res + [0] * (uci.SYMBOLS_MAX - symbols),
                               [counts[0][0], counts[1][0]], [counts[0][1], counts[1][1]], [counts[0][2], counts[1][2]],
                               [counts[0][3], counts[1][3]], 0)
        assert uci.fits(record)
        job = uci_job(q, shape(), ue, test=lambda job: True)
        tag, llr_addr, out_addr = job.tag, job.llr_addr, job.out_addr
        return UciJob(rng, tag, ue, q, record, blocks, llr_addr, out_addr)

    section = begin("spill", alone=True)
    section.jobs = [spill_job(2, 0, 4, [0, 2], [12, 4, 12, 12], False, [(0, 0, 5, 0), (0, 0, 5, 0)], 1),
                    spill_job(6, 1, 4, [0, 2], [12, 4, 12, 12], False, [(6, 0, 2, 1), (3, 0, 2, 0)], 2),
                    spill_job(2, 2, 4, [0, 2], [12, 4, 12, 12], True, [(7, 7, 2, 9), (5, 5, 2, 3)], 2),
                    spill_job(4, 3, 5, [0, 2], [8, 3, 10, 6, 9], False, [(5, 0, 3, 2), (3, 0, 2, 2)], 2),
                    spill_job(2, 4, 7, [1, 4], [6, 1, 2, 2, 30, 9, 14], True, [(3, 2, 9, 7), (6, 6, 5, 4)], 3)]
    interleaved(section)
    out.section(section)

    (out_dir / "uci_top_cases.txt").write_text("\n".join(out.lines) + "\n")


if __name__ == "__main__":
    main()
