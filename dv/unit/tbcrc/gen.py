#!/usr/bin/env python3
"""Jobs and expected verdicts for the ly_tbcrc testbench."""

import pathlib
import random
import re
import sys

import galois

ROOT = pathlib.Path(__file__).resolve().parents[3]
GENERATORS = {True: (24, 0x864CFB, "CRC24A"), False: (16, 0x1021, "CRC16")}
C_MAX = 152
PAYLOAD_MAX = 8448
SEEDS = {"large": 1, "small": 2}


def crc_bits(bits, wide, state=0):
    """Serial CRC of a '0'/'1' string, zero start, no reflection or final XOR."""
    degree, poly, _ = GENERATORS[wide]
    mask = (1 << degree) - 1
    top = degree - 1
    for bit in bits:
        if ((state >> top) & 1) ^ (bit == "1"):
            state = ((state << 1) & mask) ^ poly
        else:
            state = (state << 1) & mask
    return state


def multiply(a, b, wide):
    """LSE-first product a * b mod g(x)."""
    degree, poly, _ = GENERATORS[wide]
    product = 0
    for i in range(degree):
        if (b >> i) & 1:
            product ^= a
        carry = (a >> (degree - 1)) & 1
        a = (a << 1) & ((1 << degree) - 1)
        if carry:
            a ^= poly
    return product


def read_tables():
    text = (ROOT / "rtl" / "ly_tbcrc_pkg.sv").read_text()
    tables = {}
    # Only CRC24A has a table; a CRC16 job is a single code block
    for wide, (_, _, name) in [(True, GENERATORS[True])]:
        match = re.search(name + r"_POWERS\[POWERS\]\s*=\s*'\{(.*?)\};", text, flags=re.S)
        if not match:
            sys.exit(f"FAIL: {name}_POWERS not found in the table package")
        values = [value.strip() for value in match.group(1).split(",")]
        if not all(re.fullmatch(r"24'h[0-9A-Fa-f]{6}", value) for value in values):
            sys.exit(f"FAIL: unparsed entry in {name}_POWERS")
        tables[wide] = [int(value[4:], 16) for value in values]
    return tables


def check_tables(tables, rng):
    """Tables and the square-and-multiply combine against galois."""
    x = galois.Poly.Int(2)
    for wide, table in tables.items():
        degree, poly, name = GENERATORS[wide]
        g = galois.Poly.Int((1 << degree) | poly)
        if ((C_MAX - 1) * PAYLOAD_MAX).bit_length() > len(table):
            sys.exit(f"FAIL: {name} table has {len(table)} entries, too few for the largest k")
        for j, value in enumerate(table):
            if value != int(pow(x, 1 << j, g)):
                sys.exit(f"FAIL: {name} x^(2^{j}) mod g is {value:06x} in the table")
        for _ in range(200):
            partial = rng.getrandbits(degree)
            k = rng.randrange(1 << len(table))
            product = partial
            for j in range(len(table)):
                if (k >> j) & 1:
                    product = multiply(product, table[j], wide)
            expected = int((galois.Poly.Int(partial) * pow(x, k, g)) % g)
            if product != expected:
                sys.exit(f"FAIL: {name} square-and-multiply of {partial:06x} by x^{k} is {product:06x}, galois {expected:06x}")
        print(f"{name}: {len(table)} powers and 200 products agree with galois")


def make_job(rng, c, payload, wide, flip, sent):
    degree = GENERATORS[wide][0]
    # The transport block holds its own CRC, so it is longer than the generator's degree
    while c * payload < degree + 8:
        payload += 8
    total = c * payload
    body = "".join(format(rng.getrandbits(payload), f"0{payload}b") for _ in range(c))
    head = body[:total - degree]
    bits = head + format(crc_bits(head, wide), f"0{degree}b")
    if flip:
        position = rng.randrange(total)
        bits = bits[:position] + ("1" if bits[position] == "0" else "0") + bits[position + 1:]

    blocks = [bits[index * payload:(index + 1) * payload] for index in range(c)]
    partials = [crc_bits(block, wide) for block in blocks]
    serial = crc_bits(bits, wide)

    # The combine the unit computes, in galois
    _, poly, name = GENERATORS[wide]
    g = galois.Poly.Int((1 << degree) | poly)
    x = galois.Poly.Int(2)
    combined = galois.Poly.Int(0)
    for index, partial in enumerate(partials):
        combined += galois.Poly.Int(partial) * pow(x, (c - 1 - index) * payload, g)
    if int(combined % g) != serial:
        sys.exit(f"FAIL: {name} combine of C={c} P={payload} gives {int(combined % g):06x}, serial CRC {serial:06x}")

    order = list(range(c))
    rng.shuffle(order)
    return {"c": c, "payload": payload, "wide": wide, "ok": int(serial == 0), "partials": [(cb, partials[cb]) for cb in order[:sent]]}


def main():
    out = pathlib.Path(sys.argv[1])
    build = sys.argv[2]
    rng = random.Random(SEEDS[build])
    check_tables(read_tables(), rng)

    jobs = []

    # Largest exponent, both verdicts
    for flip in (False, True):
        jobs.append(make_job(rng, C_MAX, PAYLOAD_MAX - 24, True, flip, C_MAX))

    # Single code block, either generator
    for index in range(10):
        payload = 8 * rng.randint(4, PAYLOAD_MAX // 8)
        jobs.append(make_job(rng, 1, payload, index % 2 == 0, index % 4 >= 2, 1))

    # Random sizes, short payloads mostly, to keep the reference CRC quick
    for index in range(56):
        c = rng.choice([2, 3, rng.randint(2, 40), rng.randint(2, C_MAX)])
        payload = 8 * (rng.randint(1, 48) if rng.random() < 0.8 else rng.randint(1, (PAYLOAD_MAX - 24) // 8))
        jobs.append(make_job(rng, c, payload, True, index % 2 == 1, c))

    # Jobs released 0 to 15 cycles after their last partial without a verdict, which sweeps the release across the
    # pipeline. Half of them never send all their partials.
    for index in range(32):
        c = rng.randint(2, 60)
        sent = c if index % 2 else rng.randint(1, c - 1)
        job = make_job(rng, c, 8 * rng.randint(1, 32), True, False, sent)
        job["release"] = (index // 2) % 16
        jobs.append(job)

    rng.shuffle(jobs)
    lines = [str(len(jobs))]
    for job in jobs:
        lines.append(f"{job['c']} {job['payload']} {int(job['wide'])} {job['ok']} {len(job['partials'])} {job.get('release', -1)}")
        lines += [f"{cb} {crc:06x}" for cb, crc in job["partials"]]
    (out / "jobs.txt").write_text("\n".join(lines) + "\n")

    complete = [job for job in jobs if "release" not in job]
    passing = sum(job["ok"] for job in complete)
    print(f"{len(jobs)} jobs: {passing} pass, {len(complete) - passing} fail, {len(jobs) - len(complete)} abandoned")


if __name__ == "__main__":
    main()
