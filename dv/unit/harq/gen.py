#!/usr/bin/env python3
"""Cases and expected values for the phase-2 unit test, from the interface rules."""
import os
import random
import sys

BG_INFO = {0: 22, 1: 10}
BG_ROWS = {0: 46, 1: 42}
BG_NCB = {0: 66, 1: 50}

ERR_LLR_READ = 0x10
ERR_SB_READ = 0x11
ERR_SB_WRITE = 0x12
ERR_SB_WINDOW = 0x13
ERR_DEADLINE = 0x20

CB_FIELDS = ["tag", "ue", "cb", "last", "reload", "bg2", "zc", "fold", "kp", "filler", "ncb", "c", "fill_end",
             "sb_addr", "sb_offset", "sb_base", "sb_limit", "harq", "ndi", "iter_cap", "err_in", "abort"]
# Written after the knobs of the block line
CB_FIELDS_LATE = ["sb_format", "combined_in", "sb_lost"]

# 4-bit soft-buffer quantizer of the specification's table
THRESHOLDS = [1, 4, 7, 10, 15, 21, 29]
LEVELS = [0, 2, 5, 8, 12, 17, 24, 34]


def quantize(value):
    """Nibble of a combined value: sign in bit 3, index of thresholds at most |v| in bits 2:0."""
    index = sum(1 for t in THRESHOLDS if t <= abs(value))
    return (8 if value < 0 and index > 0 else 0) | index


def dequantize(nibble):
    level = LEVELS[nibble & 7]
    return -level if nibble & 8 else level


def stride_of(ncb, sb_format):
    return 32 * -(-ncb // (64 if sb_format else 32))


def build_params(build):
    if build == "small":
        return {"lanes": 96, "fold_max": 4}
    return {"lanes": 384, "fold_max": 1}


def fold_of(zc, lanes):
    if zc <= lanes:
        return 0
    if zc <= 2 * lanes:
        return 1
    base = zc
    while base % 2 == 0:
        base //= 2
    if zc <= 3 * lanes and base in (3, 9, 15):
        return 2
    return 3


def sat(value):
    return max(-127, min(127, value))


def shape_of(cb):
    return (cb["bg2"], cb["zc"], cb["c"], cb["ncb"], cb["sb_base"] + cb["sb_offset"])


def read_position(memory, base, p, sb_format):
    if not sb_format:
        return memory.get(base + p, 0)
    return dequantize((memory.get(base + p // 2, 0) >> (4 * (p % 2))) & 15)


def write_positions(memory, base, values, sb_format):
    """Bytes written for positions 0 to len(values) - 1; a lone last position leaves its upper nibble zero."""
    written = {}
    if not sb_format:
        for p, v in enumerate(values):
            written[base + p] = v
    else:
        for b in range((len(values) + 1) // 2):
            low = quantize(values[2 * b])
            high = quantize(values[2 * b + 1]) if 2 * b + 1 < len(values) else 0
            written[base + b] = low | (high << 4)
    memory.update(written)
    return written


class Model:
    """Pointer table and soft-buffer memory as the specification states them.

    The generator says where each job starts (start_job), which of its code
    blocks never reach phase 2 (skip) and when its last record is out
    (end_job), because it knows the jobs it builds."""

    def __init__(self, params):
        self.params = params
        self.table = {}
        self.memory = {}
        self.jobs = {}

    def start_job(self, tag):
        self.jobs[tag] = None

    def skip(self, tag):
        """A block of the job failed before phase 2, so the job can't be stored."""
        job = self.jobs.get(tag)
        if job is None:
            self.jobs[tag] = {"pending_skip": True}
        else:
            job["ok"] = False

    def end_job(self, tag, ue, harq, clean):
        """The job's last record is out. A job with a block that was not
        loaded or not written leaves its process empty."""
        self.jobs.pop(tag, None)
        if not clean:
            self.table.pop((ue, harq), None)

    def reset(self, lost_addresses):
        self.table = {}
        self.jobs = {}
        for address in lost_addresses:
            self.memory.pop(address, None)

    def lookup(self, cb):
        """Returns L_old, combined and flush flags of a job's first block."""
        entry = self.table.get((cb["ue"], cb["harq"]))
        if entry and entry["ndi"] == cb["ndi"]:
            if entry["shape"] == shape_of(cb) and entry["format"] == cb["sb_format"]:
                return entry["fill"], entry["fill"] > 0, False
            return 0, False, True
        return 0, False, False

    def phase2(self, cb, staged, write_fail, window_fail, read_fail):
        """Returns the expected outcome of one code block."""
        lanes = self.params["lanes"]
        fold_max = self.params["fold_max"]
        tag = cb["tag"]
        job = self.jobs.get(tag)
        if not cb["reload"] and (job is None or "old" not in job):
            old, combined, flush = self.lookup(cb)
            self.table.pop((cb["ue"], cb["harq"]), None)
            ok = not (job and job.get("pending_skip"))
            job = {"old": old, "new": max(old, cb["fill_end"]), "ok": ok, "combined": combined, "flush": flush}
            self.jobs[tag] = job
        fill_old, fill_new = job["old"], job["new"]
        zc = cb["zc"]
        kb = BG_INFO[cb["bg2"]]
        columns_needed = -(-fill_new // zc)
        layers = min(max(columns_needed + 2 - kb, 4), BG_ROWS[cb["bg2"]])
        cols = kb + layers
        result = {"layers": layers, "writes": {}, "app": {}, "combined": job["combined"], "flush": job["flush"]}
        err = cb["err_in"]
        # A reload of new data whose soft buffer is 4-bit or missed a write is loaded again from its
        # LLRs and reads no soft buffer
        from_llr = cb["reload"] and (cb["sb_format"] or cb["sb_lost"]) and not cb["combined_in"]
        if err == 0:
            # A reload from the pool owns no staging buffer, so a stop of the one it names is not its own
            if cb["abort"] and (not cb["reload"] or from_llr):
                err = ERR_DEADLINE
            elif read_fail:
                err = ERR_SB_READ
            elif window_fail:
                err = ERR_SB_WINDOW
        combined = []
        base = cb["sb_addr"]
        sb_format = cb["sb_format"]
        for p in range(fill_new):
            stored = read_position(self.memory, base, p, sb_format)
            if from_llr:
                combined.append(sat(staged.get(p, 0)))
            elif cb["reload"]:
                combined.append(stored)
            else:
                old = stored if p < fill_old else 0
                combined.append(sat(old + staged.get(p, 0)))
        if err == 0:
            filler_lo = cb["kp"] - 2 * zc
            filler_hi = (kb - 2) * zc
            fold = cb["fold"] + 1
            for col in range(cols):
                column = [0] * zc
                if col >= 2:
                    for i in range(zc):
                        p = (col - 2) * zc + i
                        if filler_lo <= p < filler_hi:
                            column[i] = 127
                        elif p < fill_new:
                            column[i] = combined[p]
                for f in range(fold):
                    word = [0] * lanes
                    for i in range(lanes):
                        if i * fold + f < zc:
                            word[i] = column[i * fold + f]
                    result["app"][col * fold_max + f] = word
        if not cb["reload"] and err == 0 and not write_fail:
            result["writes"] = write_positions(self.memory, base, combined, sb_format)
        if not cb["reload"]:
            if err != 0 or write_fail:
                job["ok"] = False
            if cb["last"]:
                if job["ok"]:
                    self.table[(cb["ue"], cb["harq"])] = {"ndi": cb["ndi"], "shape": shape_of(cb), "format": sb_format,
                                                          "fill": fill_new}
        result["err"] = err
        result["reloaded"] = bool(cb["reload"] and sb_format and not from_llr)
        # A beat holds 32 positions, or 64 in the 4-bit format
        unit = 64 if sb_format else 32
        fill_read = 0 if from_llr else (fill_new if cb["reload"] else fill_old)
        result["read_beats"] = -(-fill_read // unit)
        result["write_beats"] = 0 if cb["reload"] else -(-fill_new // unit)
        # Every first load opens a pairing entry with the writer and reports, whatever its errors
        result["sbdone"] = not cb["reload"]
        result["sbdone_err"] = ERR_SB_WRITE if write_fail else 0
        return result


def random_staged(rng, cb, fill_end):
    zc = cb["zc"]
    filler_lo = cb["kp"] - 2 * zc
    filler_hi = filler_lo + cb["filler"]
    staged = {}
    for p in range(fill_end):
        if filler_lo <= p < filler_hi:
            continue
        staged[p] = rng.choice([rng.randint(-127, 127), rng.randint(-20, 20), 127, -127])
    return staged


def make_cb(rng, params, tag, ue, harq, ndi, bg2, zc, c, index, fill_fraction, sb_base, sb_offset, reload=0, limit=None, iter_cap=8,
            sb_format=0, ncb=None):
    kb = BG_INFO[bg2]
    k = kb * zc
    filler = rng.randrange(0, zc) & ~7
    kp = k - filler
    ncb = ncb if ncb is not None else BG_NCB[bg2] * zc
    stride = stride_of(ncb, sb_format)
    fill_end = ncb if fill_fraction >= 1 else max(int(ncb * fill_fraction), kp - 2 * zc + filler + 1)
    return {
        "tag": tag, "ue": ue, "cb": index, "last": int(index == c - 1), "reload": reload, "bg2": bg2, "zc": zc,
        "fold": fold_of(zc, params["lanes"]), "kp": kp, "filler": filler, "ncb": ncb, "c": c, "fill_end": fill_end,
        "sb_addr": sb_base + sb_offset + index * stride, "sb_offset": sb_offset, "sb_base": sb_base,
        "sb_limit": limit if limit is not None else sb_base + 0x100000, "harq": harq, "ndi": ndi, "iter_cap": iter_cap,
        "err_in": 0, "abort": 0, "sb_format": sb_format, "combined_in": 0, "sb_lost": 0,
    }


def hex_bytes(values):
    return "".join("%02x" % (v & 0xFF) for v in reversed(values))


class Writer:
    """Case file lines. Knob lines set the memory model: latency range, ready
    percentage, extra write-response latency and response gap percentage.
    Jobs run one after another, and each one ends, as the result writer ends
    it, before the next one starts."""

    def __init__(self, model):
        self.model = model
        self.lines = []
        self.open_processes = set()
        self.current = None

    def start_job(self, tag, ue=None, harq=None):
        self.finish_job()
        self.current = {"tag": tag, "ue": ue, "harq": harq, "clean": True}
        self.model.start_job(tag)

    def skip(self, tag):
        self.current["clean"] = False
        self.model.skip(tag)

    def stop_after_load(self):
        """A block of the job was stopped by its deadline while resident."""
        self.current["clean"] = False

    def finish_job(self):
        job = self.current
        self.current = None
        if job is None or job["ue"] is None:
            return
        self.lines.append("end_job %x %x %x %x" % (job["tag"], job["ue"], job["harq"], int(job["clean"])))
        self.model.end_job(job["tag"], job["ue"], job["harq"], job["clean"])

    def drain(self):
        self.lines.append("drain")
        self.open_processes = set()

    def knob(self, latency_min, latency_max, ready_pct, b_extra=0, gap_pct=20):
        self.lines.append("knob %x %x %x %x %x" % (latency_min, latency_max, ready_pct, b_extra, gap_pct))

    def cb(self, cb, staged, write_fail=False, window_fail=False, read_fail=False, measure=0, reset_at=0, overlap=0,
           stop_reads=False):
        # A job starts only once the earlier job of its process has completed
        process = (cb["ue"], cb["harq"])
        job = self.model.jobs.get(cb["tag"])
        if not cb["reload"] and (job is None or "old" not in job) and process in self.open_processes:
            self.drain()
        if not cb["reload"]:
            self.open_processes.add(process)
        if reset_at:
            self.open_processes = set()
            self.current = None
            result = {"err": 0, "layers": 0, "app": {}, "sbdone": False, "sbdone_err": 0, "combined": False,
                      "flush": False, "reloaded": False, "read_beats": 0, "write_beats": 0, "writes": {}}
        else:
            result = self.model.phase2(cb, staged, write_fail, window_fail, read_fail)
            job = self.current
            if job is not None and job["tag"] == cb["tag"] and not cb["reload"]:
                if job["ue"] is None:
                    job["ue"], job["harq"] = cb["ue"], cb["harq"]
                if result["err"] != 0 or write_fail:
                    job["clean"] = False
        self.lines.append("cb " + " ".join("%x" % cb[f] for f in CB_FIELDS) + " %x %x %x " % (measure, reset_at, 2 if stop_reads else overlap)
                          + " ".join("%x" % cb[f] for f in CB_FIELDS_LATE))
        words = {}
        for p, v in staged.items():
            words.setdefault(p // 32, [0] * 32)[p % 32] = v
        self.lines.append("stage %x" % len(words))
        for w in sorted(words):
            self.lines.append("%x %s" % (w, hex_bytes(words[w])))
        self.lines.append("expect %x %x %x %x %x %x %x %x %x %x" % (
            result["err"], result["layers"], int(result["err"] == 0), int(result["sbdone"]), result["sbdone_err"],
            int(result["combined"]), int(result["flush"]), int(result["reloaded"]), result["read_beats"], result["write_beats"]))
        self.lines.append("app %x" % len(result["app"]))
        for addr in sorted(result["app"]):
            self.lines.append("%x %s" % (addr, hex_bytes(result["app"][addr])))
        return result

    def check_memory(self, addresses):
        beats = {}
        for a in addresses:
            beats.setdefault(a // 32, {})[a % 32] = self.model.memory[a] & 0xFF
        self.lines.append("mem %x" % len(beats))
        for b in sorted(beats):
            values = [0] * 32
            mask = 0
            for k, v in beats[b].items():
                values[k] = v
                mask |= 1 << k
            self.lines.append("%x %s %08x" % (b, hex_bytes(values), mask))


def main():
    out_dir, build = sys.argv[1], sys.argv[2]
    params = build_params(build)
    rng = random.Random(20261220 + (1 if build == "small" else 0))
    model = Model(params)
    out = Writer(model)
    lines = out.lines

    base_ue1 = 0x12_0000_0000
    base_ue2 = 0x13_0000_0000
    base_ue3 = 0x14_0000_0000
    base_ue6 = 0x15_0000_0000
    big_zc = 384
    mid_zc = 144 if build == "small" else 208
    tag = 0

    # New data, then a retransmission of the same process that combines
    out.knob(0, 200, 60)
    written = []
    out.start_job(tag)
    for index in range(2):
        cb = make_cb(rng, params, tag, 1, 3, 0, 1, mid_zc, 2, index, 0.55, base_ue1, 0x400)
        written += list(out.cb(cb, random_staged(rng, cb, cb["fill_end"]))["writes"].keys())
    out.check_memory(written)
    tag += 1
    written = []
    out.start_job(tag)
    for index in range(2):
        cb = make_cb(rng, params, tag, 1, 3, 0, 1, mid_zc, 2, index, 1.0, base_ue1, 0x400)
        staged = random_staged(rng, cb, rng.randint(cb["ncb"] // 3, cb["ncb"]))
        written += list(out.cb(cb, staged)["writes"].keys())
        # An evicted block reloads from its soft buffer while its writes may be in flight
        reload = dict(cb)
        reload["reload"] = 1
        out.cb(reload, {})
    out.check_memory(written)
    tag += 1

    # Same process and NDI with another shape: flushed, and both blocks say so
    out.start_job(tag)
    for index in range(2):
        cb = make_cb(rng, params, tag, 1, 3, 0, 1, 2 * mid_zc if 2 * mid_zc <= 384 else 96, 2, index, 0.7, base_ue1, 0x400)
        out.cb(cb, random_staged(rng, cb, cb["ncb"] // 2))
    tag += 1

    # SLVERR on one soft-buffer write, then a retransmission on that process starts clean
    out.start_job(tag)
    cb = make_cb(rng, params, tag, 2, 0, 1, 0, big_zc, 1, 0, 0.6, base_ue2, 0)
    lines.append("err_add %x %x 1" % (cb["sb_addr"] + 600, cb["sb_addr"] + 1200))
    out.cb(cb, random_staged(rng, cb, cb["fill_end"]), write_fail=True)
    out.drain()
    lines.append("err_clear")
    tag += 1
    # The retransmission runs once with an ideal memory to measure the stream rate
    out.start_job(tag)
    cb = make_cb(rng, params, tag, 2, 0, 1, 0, big_zc, 1, 0, 1.0, base_ue2, 0)
    out.knob(0, 0, 100, gap_pct=0)
    result = out.cb(cb, random_staged(rng, cb, cb["ncb"]), measure=1)
    out.drain()
    tag += 1
    # and again, now combining with the whole stored buffer
    out.start_job(tag)
    cb = make_cb(rng, params, tag, 2, 0, 1, 0, big_zc, 1, 0, 1.0, base_ue2, 0)
    result = out.cb(cb, random_staged(rng, cb, cb["ncb"]), measure=1)
    assert result["combined"]
    out.drain()
    out.knob(0, 200, 60)
    out.check_memory(list(result["writes"].keys()))
    tag += 1

    # Soft buffer past the window: the block fails and the process is emptied
    out.start_job(tag)
    cb = make_cb(rng, params, tag, 3, 1, 0, 1, mid_zc, 1, 0, 0.8, base_ue3, 0x40)
    cb["sb_limit"] = cb["sb_addr"] + (cb["fill_end"] // 2) // 32 * 32
    out.cb(cb, random_staged(rng, cb, cb["fill_end"]), window_fail=True)
    lines.append("guard %x %x" % (cb["sb_limit"], cb["sb_addr"] + cb["ncb"] + 32))
    tag += 1
    out.start_job(tag)
    cb = make_cb(rng, params, tag, 3, 1, 0, 1, mid_zc, 1, 0, 0.8, base_ue3, 0x40)
    out.cb(cb, random_staged(rng, cb, cb["fill_end"]))
    tag += 1

    # Small lifting size, several columns in one 32-position word
    for zc in (20, 6):
        out.start_job(tag)
        cb = make_cb(rng, params, tag, 4, 2, 0, 1, zc, 1, 0, 0.9, base_ue3 + 0x100000, 0)
        out.cb(cb, random_staged(rng, cb, cb["fill_end"]))
        tag += 1

    # Retransmission with a read error, then a deadline stop, then a phase-1 error
    out.start_job(tag)
    cb = make_cb(rng, params, tag, 5, 4, 0, 1, mid_zc, 1, 0, 0.5, base_ue3 + 0x200000, 0)
    out.cb(cb, random_staged(rng, cb, cb["fill_end"]))
    tag += 1
    out.start_job(tag)
    cb = make_cb(rng, params, tag, 5, 4, 0, 1, mid_zc, 1, 0, 0.9, base_ue3 + 0x200000, 0)
    out.drain()
    lines.append("err_add %x %x 0" % (cb["sb_addr"], cb["sb_addr"] + 1))
    out.cb(cb, random_staged(rng, cb, cb["fill_end"]), read_fail=True)
    lines.append("err_clear")
    tag += 1
    out.start_job(tag)
    cb = make_cb(rng, params, tag, 5, 5, 0, 1, mid_zc, 1, 0, 0.9, base_ue3 + 0x300000, 0)
    cb["abort"] = 1
    out.cb(cb, random_staged(rng, cb, cb["fill_end"]))
    tag += 1
    out.start_job(tag)
    cb = make_cb(rng, params, tag, 5, 6, 0, 1, mid_zc, 1, 0, 0.9, base_ue3 + 0x400000, 0)
    cb["err_in"] = ERR_LLR_READ
    out.cb(cb, {})
    tag += 1

    # Errors carried in from phase 1 on blocks of longer jobs. Each such block still opens a
    # pairing entry and reports, its job can't be stored, and the next job on the process
    # starts without combining. A reload that carries an error reports nothing, because its
    # first load already did.
    def job_errors(job_tag, ue, harq, c, fraction, errors, reload_error=None):
        out.start_job(job_tag, ue, harq)
        for index in range(c):
            cb = make_cb(rng, params, job_tag, ue, harq, 0, 1, mid_zc, c, index, fraction, base_ue3 + 0x500000 + harq * 0x40000, 0)
            cb["err_in"] = errors.get(index, 0)
            out.cb(cb, random_staged(rng, cb, cb["fill_end"]) if cb["err_in"] == 0 else {})
            if reload_error is not None and index == 0:
                reload = dict(cb)
                reload["reload"] = 1
                reload["err_in"] = reload_error
                out.cb(reload, {})
        out.drain()

    job_errors(tag, 11, 13, 2, 0.6, {})
    job_errors(tag + 1, 11, 13, 3, 0.8, {1: ERR_LLR_READ})
    job_errors(tag + 2, 11, 13, 2, 0.5, {})
    job_errors(tag + 3, 11, 14, 2, 0.6, {0: ERR_DEADLINE})
    job_errors(tag + 4, 11, 14, 2, 0.7, {}, reload_error=ERR_DEADLINE)
    job_errors(tag + 5, 11, 14, 2, 0.5, {})
    tag += 6

    # Blocks that fail in phase 1 never reach phase 2. A job whose first block
    # failed: its second block looks the process up and combines, and the
    # process ends up empty, so the next job on it does not combine.
    def job(job_tag, indexes, c, fraction, skipped=()):
        out.start_job(job_tag, 6, 7)
        for index in range(c):
            if index in skipped:
                out.skip(job_tag)
            if index in indexes:
                cb = make_cb(rng, params, job_tag, 6, 7, 1, 1, mid_zc, c, index, fraction, base_ue6, 0)
                out.cb(cb, random_staged(rng, cb, cb["fill_end"]))
        out.drain()

    job(tag, (0, 1), 2, 0.6)
    job(tag + 1, (1,), 2, 0.8, skipped=(0,))
    job(tag + 2, (0, 1), 2, 0.6)

    # A job that lost its last block leaves its tag open. The next job on that
    # tag starts again at block 0 and must not continue the old one.
    job(tag + 2, (0,), 2, 0.7, skipped=(1,))
    job(tag + 2, (0, 1), 2, 0.5)
    tag += 3

    # The same loss with a later job on the tag that lost its first two
    # blocks. Its last block is the first to arrive, so it looks up its own
    # process (a valid retransmission entry) and combines with it, and the
    # process ends up empty because two blocks were never loaded. A job that
    # lost every block empties its process too.
    def job_on(job_tag, harq, indexes, c, fraction, skipped=()):
        out.start_job(job_tag, 10, harq)
        for index in range(c):
            if index in skipped:
                out.skip(job_tag)
            if index in indexes:
                cb = make_cb(rng, params, job_tag, 10, harq, 1, 1, mid_zc, c, index, fraction, base_ue6 + 0x800000 + harq * 0x40000, 0)
                out.cb(cb, random_staged(rng, cb, cb["fill_end"]))
        out.drain()

    job_on(tag, 8, (0, 1, 2), 3, 0.6)
    job_on(tag + 1, 10, (0, 1), 3, 0.7, skipped=(2,))
    job_on(tag + 1, 8, (2,), 3, 0.8, skipped=(0, 1))
    job_on(tag + 2, 8, (0, 1, 2), 3, 0.5)
    job_on(tag + 3, 11, (0,), 1, 0.6)
    job_on(tag + 4, 11, (), 1, 0.7, skipped=(0,))
    job_on(tag + 5, 11, (0,), 1, 0.5)
    tag += 6

    # A deadline stop of a first load that is held back because the pairing table
    # is full, and one in the cycle the load is taken with the last place free.
    # Either way the block is stopped in phase 2 and still reports, so the
    # writer's count of open blocks comes back down.
    for mode in (2, 3):
        out.start_job(tag)
        out.drain()
        cb = make_cb(rng, params, tag, 13, mode, 0, 1, mid_zc, 1, 0, 0.8, base_ue6 + 0xC00000 + mode * 0x40000, 0)
        cb["abort"] = mode
        out.cb(cb, random_staged(rng, cb, cb["fill_end"]))
        tag += 1

    # The UE's soft-buffer window moves between two jobs of one process. The
    # second job has the same NDI, offset and code shape, but its buffer is
    # elsewhere, so it is new data and its records carry the flush flag.
    for window in (0x100000, 0x200000):
        out.start_job(tag)
        cb = make_cb(rng, params, tag, 14, 4, 1, 1, mid_zc, 1, 0, 0.6 if window == 0x100000 else 0.9,
                     base_ue6 + 0xD00000 + window, 0x1000)
        out.cb(cb, random_staged(rng, cb, cb["fill_end"]))
        tag += 1

    # A job whose blocks all loaded cleanly, one of which was then stopped by
    # its deadline while resident, leaves its process empty as well
    job_on(tag, 12, (0,), 1, 0.6)
    job_on(tag + 1, 12, (0, 1), 2, 0.7)
    out.stop_after_load()
    job_on(tag + 2, 12, (0, 1), 2, 0.5)
    tag += 3

    # Reload while the block's own writes wait for slow responses: its reads
    # must wait for them
    out.knob(20, 60, 100, 600)
    out.start_job(tag)
    cb = make_cb(rng, params, tag, 7, 9, 0, 1, mid_zc, 1, 0, 1.0, base_ue6 + 0x300000, 0)
    result = out.cb(cb, random_staged(rng, cb, cb["ncb"]))
    reload = dict(cb)
    reload["reload"] = 1
    out.cb(reload, {}, overlap=1)
    out.drain()
    out.check_memory(list(result["writes"].keys()))
    out.knob(0, 200, 60)
    tag += 1

    # Phase 2 of a BG1 Zc 384 first transmission (K' 8448, E 9408 at rate
    # near 0.9) at 200 cycles of memory latency, in either format
    for sb_format in (0, 1):
        out.knob(200, 200, 100, gap_pct=0)
        out.start_job(tag)
        cb = make_cb(rng, params, tag, 8, sb_format, 0, 0, 384, 1, 0, 0.5, base_ue6 + 0x400000 + sb_format * 0x10000, 0,
                     sb_format=sb_format)
        cb["kp"] = 22 * 384
        cb["filler"] = 0
        cb["fill_end"] = 9408
        out.cb(cb, random_staged(rng, cb, cb["fill_end"]), measure=2)
        out.drain()
        tag += 1
        # and of a retransmission that wraps, reading and writing the whole buffer
        out.start_job(tag)
        cb = make_cb(rng, params, tag, 8, sb_format, 0, 0, 384, 1, 0, 1.0, base_ue6 + 0x400000 + sb_format * 0x10000, 0,
                     sb_format=sb_format)
        cb["kp"] = 22 * 384
        cb["filler"] = 0
        out.cb(cb, random_staged(rng, cb, cb["fill_end"]), measure=2)
        out.drain()
        out.knob(0, 200, 60)
        tag += 1

    # 4-bit soft buffers. A first transmission of an odd Ncb, so that its last byte
    # holds one position and its last beat is partial, with every level, zero, both
    # sides of every threshold and the extremes among its staged values.
    base_ue15 = 0x16_0000_0000
    special = [0, 127, -127, 126, -126, 1, -1]
    special += LEVELS[1:] + [-level for level in LEVELS[1:]]
    special += [t for t in THRESHOLDS] + [t - 1 for t in THRESHOLDS] + [-t for t in THRESHOLDS] + [1 - t for t in THRESHOLDS]

    def special_staged(cb, fill_end):
        staged = random_staged(rng, cb, fill_end)
        for n, p in enumerate(sorted(staged)):
            if n % 3 != 2:
                staged[p] = special[(n // 3 * 2 + n % 3) % len(special)]
        return staged

    odd_ncb = BG_NCB[1] * mid_zc - 1
    out.knob(0, 200, 60)
    out.start_job(tag)
    cb = make_cb(rng, params, tag, 15, 0, 0, 1, mid_zc, 1, 0, 1.0, base_ue15, 0x800, sb_format=1, ncb=odd_ncb)
    first = out.cb(cb, special_staged(cb, cb["fill_end"]))
    assert cb["fill_end"] % 2 == 1 and (cb["fill_end"] + 1) // 2 % 32 != 0
    out.check_memory(list(first["writes"].keys()))
    tag += 1

    # The retransmission adds nothing, so every stored level is written back as its own
    # index. It runs with an ideal memory to measure the stream rate, and is then
    # evicted and reloaded from its 4-bit copy.
    out.start_job(tag)
    cb = make_cb(rng, params, tag, 15, 0, 0, 1, mid_zc, 1, 0, 1.0, base_ue15, 0x800, sb_format=1, ncb=odd_ncb)
    out.knob(0, 0, 100, gap_pct=0)
    again = out.cb(cb, {}, measure=1)
    out.drain()
    out.knob(0, 200, 60)
    assert again["writes"] == first["writes"] and again["combined"]
    out.check_memory(list(again["writes"].keys()))
    reload = dict(cb)
    reload["reload"] = 1
    reload["combined_in"] = 1
    assert out.cb(reload, {})["reloaded"]
    tag += 1

    # A retransmission whose sums saturate, and its reload while its own writes wait for slow responses
    out.knob(20, 60, 100, 600)
    out.start_job(tag)
    cb = make_cb(rng, params, tag, 15, 0, 0, 1, mid_zc, 1, 0, 1.0, base_ue15, 0x800, sb_format=1, ncb=odd_ncb)
    staged = {p: rng.choice([127, -127, 100, -100, 60, -60]) for p in random_staged(rng, cb, cb["fill_end"])}
    result = out.cb(cb, staged)
    reload = dict(cb)
    reload["reload"] = 1
    reload["combined_in"] = 1
    out.cb(reload, {}, overlap=1)
    out.drain()
    out.knob(0, 200, 60)
    out.check_memory(list(result["writes"].keys()))
    tag += 1

    # New data of a smaller odd fill on the same buffer: the bytes of its last beat past its
    # last position keep the earlier job's values
    out.start_job(tag)
    cb = make_cb(rng, params, tag, 15, 0, 1, 1, mid_zc, 1, 0, 1.0, base_ue15, 0x800, sb_format=1, ncb=odd_ncb)
    cb["fill_end"] = (cb["kp"] - 2 * mid_zc + cb["filler"]) // 64 * 64 + 64 + 21
    result = out.cb(cb, special_staged(cb, cb["fill_end"]))
    last_byte = cb["sb_addr"] + (cb["fill_end"] - 1) // 2
    out.check_memory(list(result["writes"].keys()) + list(range(last_byte + 1, (last_byte // 32 + 2) * 32)))
    tag += 1

    # Format changes on one process with the same NDI and shape: each one flushes, and only a
    # job in the stored format combines. Two blocks, so the second sits a 4-bit stride on.
    base_ue12 = 0x17_0000_0000
    for sb_format, fraction in ((0, 0.6), (1, 0.7), (1, 0.9), (0, 0.8)):
        out.start_job(tag)
        written = []
        for index in range(2):
            cb = make_cb(rng, params, tag, 12, 1, 0, 1, mid_zc, 2, index, fraction, base_ue12, 0x40, sb_format=sb_format)
            written += list(out.cb(cb, special_staged(cb, cb["fill_end"]))["writes"].keys())
        out.check_memory(written)
        tag += 1

    # An evicted 4-bit block of new data is loaded again from its LLRs: phase 2 reads no soft
    # buffer, writes nothing and decodes from the same values. A 4-bit retransmission of one
    # block reloads from its soft buffer, with the flag.
    out.start_job(tag)
    for index in range(2):
        cb = make_cb(rng, params, tag, 0, 5, 1, 0, big_zc, 2, index, 0.5, base_ue12 + 0x100000, 0, sb_format=1)
        staged = special_staged(cb, cb["fill_end"])
        first = out.cb(cb, staged)
        reload = dict(cb)
        reload["reload"] = 1
        reload["combined_in"] = int(first["combined"])
        again = out.cb(reload, staged)
        assert again["app"] == first["app"] and not again["reloaded"] and not again["writes"]
    out.drain()
    tag += 1
    out.start_job(tag)
    written = []
    for index in range(2):
        cb = make_cb(rng, params, tag, 0, 5, 1, 0, big_zc, 2, index, 0.8, base_ue12 + 0x100000, 0, sb_format=1)
        first = out.cb(cb, special_staged(cb, cb["fill_end"]))
        written += list(first["writes"].keys())
        reload = dict(cb)
        reload["reload"] = 1
        reload["combined_in"] = int(first["combined"])
        assert first["combined"] and out.cb(reload, {})["reloaded"]
    out.check_memory(written)
    tag += 1

    # A deadline stop of the staging buffer that a reload names: a reload from the pool owns
    # none and goes on, a 4-bit reload of new data owns it and stops
    out.start_job(tag)
    cb = make_cb(rng, params, tag, 0, 6, 1, 0, big_zc, 1, 0, 0.9, base_ue12 + 0x200000, 0, sb_format=1)
    staged = special_staged(cb, cb["fill_end"])
    first = out.cb(cb, staged)
    for combined_in in (1, 0):
        reload = dict(cb)
        reload["reload"] = 1
        reload["combined_in"] = combined_in
        reload["abort"] = 1
        result = out.cb(reload, staged)
        assert (result["err"] == 0) == bool(combined_in)
    out.drain()
    tag += 1

    # Reset in the middle of a retransmission's phase 2 on one process, while
    # another holds a valid entry. In the first cycle after reset a job on the
    # other process arrives and must not combine, because reset empties the table.
    ue_reset = 9
    for harq, fraction in ((1, 0.7), (2, 0.5)):
        out.start_job(tag)
        cb = make_cb(rng, params, tag, ue_reset, harq, 0, 1, mid_zc, 1, 0, fraction, base_ue6 + 0x500000 + harq * 0x100000, 0)
        out.cb(cb, random_staged(rng, cb, cb["fill_end"]))
        tag += 1
    out.drain()
    out.start_job(tag)
    cb = make_cb(rng, params, tag, ue_reset, 2, 0, 1, mid_zc, 1, 0, 1.0, base_ue6 + 0x700000, 0)
    out.cb(cb, random_staged(rng, cb, cb["ncb"]), reset_at=rng.randint(150, 300))
    model.reset(range(cb["sb_addr"], cb["sb_addr"] + cb["ncb"]))
    tag += 1
    written = []
    for fraction in (0.6, 0.9):
        out.start_job(tag)
        cb = make_cb(rng, params, tag, ue_reset, 1, 0, 1, mid_zc, 1, 0, fraction, base_ue6 + 0x600000, 0)
        written += list(out.cb(cb, random_staged(rng, cb, cb["fill_end"]))["writes"].keys())
        tag += 1
    out.check_memory(sorted(set(written)))

    # Every soft-buffer write of an 8-bit job of new data fails. Its evicted block comes back
    # through phase 1 with the write loss marked: phase 2 reads none of the stale soft buffer,
    # writes nothing and gives the context the values of the first load.
    out.start_job(tag)
    cb = make_cb(rng, params, tag, 5, 9, 0, 1, mid_zc, 1, 0, 0.8, base_ue3 + 0x800000, 0)
    lines.append("err_add %x %x 1" % (cb["sb_addr"], cb["sb_addr"] + cb["ncb"]))
    staged = random_staged(rng, cb, cb["fill_end"])
    first = out.cb(cb, staged, write_fail=True)
    out.drain()
    lines.append("err_clear")
    reload = dict(cb)
    reload["reload"] = 1
    reload["sb_lost"] = 1
    again = out.cb(reload, staged)
    assert again["app"] == first["app"] and again["read_beats"] == 0 and not again["writes"] and not again["reloaded"]
    tag += 1

    # A deadline stop while a retransmission still has soft-buffer reads to issue. The next
    # block, a first transmission on another process, reads no soft buffer, so none of the
    # stopped block's reads may go out once it arrives.
    out.start_job(tag)
    cb = make_cb(rng, params, tag, 5, 7, 0, 1, mid_zc, 1, 0, 1.0, base_ue3 + 0x600000, 0)
    out.cb(cb, random_staged(rng, cb, cb["ncb"]))
    tag += 1
    out.start_job(tag)
    cb = make_cb(rng, params, tag, 5, 7, 0, 1, mid_zc, 1, 0, 1.0, base_ue3 + 0x600000, 0)
    cb["abort"] = 4
    out.cb(cb, random_staged(rng, cb, cb["ncb"]), stop_reads=True)
    tag += 1
    out.start_job(tag)
    cb = make_cb(rng, params, tag, 5, 8, 0, 1, mid_zc, 1, 0, 0.9, base_ue3 + 0x700000, 0)
    out.cb(cb, random_staged(rng, cb, cb["fill_end"]))
    tag += 1
    out.finish_job()

    lines.append("end")
    os.makedirs(out_dir, exist_ok=True)
    with open(os.path.join(out_dir, "harq_cases.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
