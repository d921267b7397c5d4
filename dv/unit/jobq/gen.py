#!/usr/bin/env python3
"""UCI descriptors and records for the job queue's unit test, each with the error code that the
model's validation gives it."""

import dataclasses
import pathlib
import random
import sys

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from lymodel import block, uci  # noqa: E402

SEEDS = {"large": 51, "small": 52}
UE = 5
SB_BASE = 0x20_0500_0000
SB_LIMIT = SB_BASE + 0x100_0000
RES_BASE = 0xA0_0500_0000
RES_LIMIT = RES_BASE + 0x40_0000
RECORD_REGION = 0x40_0000_0000
CYCLE = 1000
DEADLINE_AHEAD = 100000
HORIZON = 0x4000_0000

# Q -> (Qm, layers)
SHAPES = {1: (1, 1), 2: (2, 1), 3: (1, 3), 6: (6, 1), 8: (4, 2), 18: (6, 3), 24: (8, 3), 32: (8, 4)}

SNAP = dict(sb_base=SB_BASE, sb_limit=SB_LIMIT, res_base=RES_BASE, res_limit=RES_LIMIT, sb_format=0)

# Bits the record's fields leave out, set in every generated record
RECORD_JUNK = {0: 0xC000FFC0, 1: 0xF000F000, 2: 0xF000F000, 3: 0xF000F000, 4: 0xF000F000, 5: 0xF000F000,
               6: 0xF000F000, 7: 0xF000F000, 13: 0x5A5A5A00, 14: 0x12345678, 15: 0x9ABCDEF0}


@dataclasses.dataclass
class Case:
    name: str
    desc: block.Descriptor
    record: uci.UciRecord
    intended: int = None
    desc_err: int = 0
    rec_err: int = 0
    deadline_ahead: int = DEADLINE_AHEAD


def record(data_res, dmrs=(), hopping=False, small_ack=False, reserved=(0, 0), ack=(0, 0), csi1=(0, 0),
           csi2=(0, 0), symbols=None, out_addr=RES_BASE):
    res = list(data_res) + [0] * (uci.SYMBOLS_MAX - len(data_res))
    return uci.UciRecord(len(data_res) if symbols is None else symbols, hopping, small_ack,
                         sum(1 << l for l in dmrs), res, list(reserved), list(ack), list(csi1), list(csi2), out_addr)


def descriptor(q=32, c=3, c_first=1, e_first=None, e_rest=None, **fields):
    qm, layers = SHAPES[q]
    base = dict(zc=16, bg2=1, rv=0, qm=qm, layers=layers, tbcrc24=1, kp=144, filler=16, c=c, c_first=c_first,
                harq=3, ndi=1, iter_cap=8, ncb=800, e_first=e_first or q, e_rest=e_rest or q, deadline=0,
                sw_tag=0, sb_offset=0x1000, llr_addr=0x30_0000_0003, out_addr=RES_BASE + 0x101,
                status_addr=RES_BASE + 0x8000, uci_present=1, uci_addr=0)
    base.update(fields)
    return block.Descriptor(**base)


def fit_e(d, r, extra=0):
    """E values whose REs add up to the record's UL-SCH REs plus extra, with C and C_first as given.
    Leading blocks take what the others leave, so C_first must be at least 1 unless the split is even."""
    q = d.qm * d.layers
    total = uci.ulsch_res(r) + extra
    if d.c_first == 0:
        if total % d.c:
            raise ValueError(f"{total} REs do not split evenly over {d.c} blocks")
        return dataclasses.replace(d, e_rest=q * (total // d.c))
    rest = total // d.c
    lead, left = divmod(total - rest * (d.c - d.c_first), d.c_first)
    if left:
        raise ValueError(f"{total} REs do not split over {d.c_first} leading blocks")
    return dataclasses.replace(d, e_first=q * lead, e_rest=q * rest if d.c_first < d.c else d.e_rest)


def capacities(r, hop):
    """(REs from l1 on, UCI-capable REs) of a hop."""
    start, end = r.hops()[hop]
    l1 = r.first_after_dmrs(start, end)
    from_l1 = 0 if l1 is None else sum(r.capable(l) for l in range(l1, end))
    return from_l1, sum(r.capable(l) for l in range(start, end))


def in_range(r):
    """Whether the record passes UCI_RANGE's symbol, hopping and HARQ-ACK rules."""
    return (1 <= r.symbols <= uci.SYMBOLS_MAX and (not r.hopping or r.symbols >= 2)
            and (r.hopping or not (r.reserved[1] or r.ack[1] or r.csi1[1] or r.csi2[1]))
            and (r.small_ack or not any(r.ack)))


def fit_failures(r):
    """Numbers of the UCI_FIT conditions that a record breaks, from the closed-form rule. U(a, b)
    counts the UCI-capable REs of symbols a to b - 1, and a hop without l1 has l1 = N."""
    n = r.symbols
    capable = [r.capable(l) for l in range(n)]

    def u(a, b=n):
        return sum(capable[a:b])

    hops = r.hops()
    s1 = hops[-1][0] if r.hopping else n
    l1 = [r.first_after_dmrs(start, end) for start, end in hops] + [None]
    l1 = [n if l is None else l for l in l1]
    r0, r1 = r.reserved
    a0, a1 = r.ack
    c10, c11 = r.csi1
    c20, c21 = r.csi2
    r_all = r0 + r1
    r_in0 = min(r0, u(l1[0], s1))
    r_in1 = r_all - r_in0
    spill1 = max(0, c10 - (u(0, s1) - r_in0))
    c1_in1 = c11 + spill1
    c1_in0 = c10 + c11 - c1_in1
    o_in0 = c1_in0 + (0 if r.small_ack else r_in0)
    o_in1 = c1_in1 + (0 if r.small_ack else r_in1)
    held = {
        1: r0 <= u(l1[0]),
        2: r1 <= u(l1[1]) - max(0, r0 - u(l1[0], l1[1])),
        3: c10 <= u(0) - r_all,
        4: c11 <= u(s1) - r_in1 - spill1,
        5: c20 <= u(0) - o_in0 - o_in1,
        6: c21 <= u(s1) - o_in1 - max(0, c20 - (u(0, s1) - o_in0)),
        7: not r.small_ack or (a0 <= r0 and a1 <= r1),
        8: r.first_csi(*hops[0]) is not None or not (c10 or c20),
    }
    return sorted(k for k, ok in held.items() if not ok)


def fits_by_placement(r):
    """Whether the placement under UCI demultiplexing puts every count within the N symbols. Only
    the number of REs that a count takes in a symbol matters here, min(r, a) by the d rule. The
    rule's A_h <= R_h stands in for HARQ-ACK's own placement, which it always lets through."""
    n = r.symbols
    capable = [r.capable(l) for l in range(n)]
    hops = r.hops()
    placed = True

    def place(count, start, available):
        nonlocal placed
        taken = [0] * n
        left = count
        for l in range(n if start is None else start, n):
            taken[l] = min(left, available(l))
            left -= taken[l]
        placed = placed and left == 0
        return taken

    def both(counts, starts, available):
        first = place(counts[0], starts[0], available)
        second = place(counts[1], starts[1], lambda l: available(l) - first[l]) if r.hopping else [0] * n
        return [x + y for x, y in zip(first, second)]

    l1 = [r.first_after_dmrs(start, end) for start, end in hops] * (1 if r.hopping else 2)
    lcsi = [r.first_csi(start, end) for start, end in hops] * (1 if r.hopping else 2)
    class_r = both(r.reserved, l1, lambda l: capable[l])
    csi1 = both(r.csi1, lcsi, lambda l: capable[l] - class_r[l])
    both(r.csi2, lcsi, lambda l: capable[l] - csi1[l] - (0 if r.small_ack else class_r[l]))
    return placed and (not r.small_ack or all(a <= x for a, x in zip(r.ack, r.reserved)))


# The specification's example of a hop-0 CSI part 1 count that goes on into hop 1
SPILL_EXAMPLE = record([12, 4, 12, 12], dmrs=(0, 2), hopping=True, csi1=(5, 5))


def expected(case):
    if case.desc_err:
        return block.ERR_DESC_READ
    d = dataclasses.replace(case.desc, deadline=(CYCLE + case.deadline_ahead) & 0xFFFFFFFF)
    return block.validate(d, SNAP, CYCLE, HORIZON, (), case.record, case.rec_err != 0)


def set_count(r, field, hop, value):
    counts = list(getattr(r, field))
    counts[hop] = value
    return dataclasses.replace(r, **{field: counts})


# Grids: distinct M_l so that a symbol given to the wrong hop or l1 changes a sum
GRID_RES = [50 + 13 * l for l in range(14)]
HOPPING = record(GRID_RES, dmrs=(2, 11), hopping=True, reserved=(20, 25), csi1=(30, 35), csi2=(40, 45))
SINGLE = record(GRID_RES, dmrs=(2, 11), reserved=(20, 0), csi1=(30, 0), csi2=(40, 0))
SMALL_ACK = record(GRID_RES, dmrs=(2, 11), hopping=True, small_ack=True, reserved=(20, 25), ack=(2, 1),
                   csi1=(30, 35), csi2=(40, 45))


def legal(name, r, d=None, extra=0, intended=block.ERR_NONE, **fields):
    d = fit_e(d or descriptor(), r, extra)
    return Case(name, d, r, intended, **fields)


def range_cases():
    cases = [legal("base_hopping", HOPPING), legal("base_single", SINGLE), legal("base_small_ack", SMALL_ACK)]
    for n, intended in ((15, uci.ERR_UCI_RANGE), (0, uci.ERR_UCI_RANGE)):
        cases.append(Case(f"symbols_{n}", fit_e(descriptor(), HOPPING), dataclasses.replace(HOPPING, symbols=n),
                          intended))
    one = record([40], csi1=(10, 0), csi2=(5, 0))
    cases.append(legal("symbols_1", one))
    cases.append(Case("symbols_1_hopping", fit_e(descriptor(), one), dataclasses.replace(one, hopping=True),
                      uci.ERR_UCI_RANGE))
    two = record([40, 41], hopping=True, csi1=(10, 11), csi2=(5, 6))
    cases.append(legal("symbols_2_hopping", two))
    thirteen = record(GRID_RES[:13], dmrs=(2, 9), hopping=True, reserved=(20, 25), csi1=(30, 35), csi2=(40, 45))
    cases.append(legal("symbols_13_hopping", thirteen))
    ignored = dataclasses.replace(thirteen, data_res=thirteen.data_res[:13] + [4095],
                                  dmrs_mask=thirteen.dmrs_mask | 1 << 13)
    cases.append(legal("past_last_symbol_ignored", ignored))
    for symbol in (0, 7, 13):
        at_limit = list(GRID_RES)
        at_limit[symbol] = 3276
        r = dataclasses.replace(HOPPING, data_res=list(at_limit))
        cases.append(legal(f"data_res_3276_at_{symbol}", r))
        at_limit[symbol] = 3277
        cases.append(Case(f"data_res_3277_at_{symbol}", fit_e(descriptor(), HOPPING),
                          dataclasses.replace(HOPPING, data_res=list(at_limit)), uci.ERR_UCI_RANGE))
    for field in ("reserved", "ack", "csi1", "csi2"):
        cases.append(Case(f"single_hop1_{field}", fit_e(descriptor(), SINGLE), set_count(SINGLE, field, 1, 1),
                          uci.ERR_UCI_RANGE))
    for hop in range(2):
        cases.append(Case(f"ack_without_bit5_hop{hop}", fit_e(descriptor(), HOPPING), set_count(HOPPING, "ack", hop, 1),
                          uci.ERR_UCI_RANGE))
    return cases


def count_limit(r, field, hop):
    """Largest count of a field in a hop with which the record still fits, or None if none does."""
    if fit_failures(set_count(r, field, hop, 0)):
        return None
    low, high = 0, 1 << 16
    while high - low > 1:
        middle = (low + high) // 2
        low, high = (middle, high) if not fit_failures(set_count(r, field, hop, middle)) else (low, middle)
    return low


CLASS_ORDER = ("reserved", "csi1", "csi2")


def fit_cases():
    cases = []

    def limits(name, base, fields):
        """Each count at the most with which the record fits, accepted, and one past it, rejected. The
        classes placed after the count's are left out, so that the count's own condition binds."""
        for field, hop in fields:
            r = base
            if field in CLASS_ORDER:
                for later in CLASS_ORDER[CLASS_ORDER.index(field) + 1:]:
                    r = dataclasses.replace(r, **{later: [0, 0]})
            limit = count_limit(r, field, hop)
            at = set_count(r, field, hop, limit)
            over = set_count(r, field, hop, limit + 1)
            tail = "_".join(str(k) for k in fit_failures(over))
            cases.append(legal(f"{name}_{field}{hop}_at_limit", at))
            cases.append(Case(f"{name}_{field}{hop}_over_breaks_{tail}", fit_e(descriptor(), at), over,
                              uci.ERR_UCI_FIT))

    # Grid of HOPPING: U(0, s1) = 547, U(l1_0, s1) = 434, U(l1_0, l1_1) = 1076 and U(l1_1) = 425. The
    # bases spill class R, class R past l1_1, CSI part 1 or CSI part 2 into hop 1, or nothing.
    class_r = [("reserved", 0), ("reserved", 1)]
    csi1 = [("csi1", 0), ("csi1", 1)]
    csi2 = [("csi2", 0), ("csi2", 1)]
    ack = [("ack", 0), ("ack", 1)]
    bases = {"even": dict(reserved=(20, 25), csi1=(30, 35), csi2=(40, 45)),
             "r_spill": dict(reserved=(500, 25), csi1=(30, 35), csi2=(40, 45)),
             "r_past_l1": dict(reserved=(1090, 5), csi1=(30, 35), csi2=(40, 45)),
             "csi1_spill": dict(reserved=(20, 25), csi1=(560, 35), csi2=(40, 45)),
             "csi2_spill": dict(reserved=(20, 25), csi1=(30, 35), csi2=(560, 45))}
    plan = (("clear", "even", class_r + csi1 + csi2), ("clear", "r_past_l1", class_r), ("clear", "r_spill", csi1 + csi2),
            ("clear", "csi1_spill", csi1 + csi2), ("clear", "csi2_spill", csi2), ("set", "even", csi2 + ack),
            ("set", "r_spill", csi1 + csi2 + ack), ("set", "csi1_spill", csi2))
    for ack_name, base_name, fields in plan:
        base = record(GRID_RES, dmrs=(2, 11), hopping=True, small_ack=ack_name == "set", **bases[base_name])
        if ack_name == "set":
            base = dataclasses.replace(base, ack=[2, 1])
        limits(f"{ack_name}_{base_name}", base, fields)

    # One hop, where conditions 1, 3 and 5 and HARQ-ACK's apply
    limits("single", SINGLE, [("reserved", 0), ("csi1", 0), ("csi2", 0)])
    limits("single_set", dataclasses.replace(SINGLE, small_ack=True, ack=[2, 0]), [("csi2", 0), ("ack", 0)])

    # l1 after two DMRS symbols, after DMRS on the hop's first symbol, and an odd symbol count
    for name, r in (("dmrs_pair", record(GRID_RES, dmrs=(2, 3, 9, 10), hopping=True, reserved=(400, 25),
                                         csi1=(30, 35), csi2=(40, 45))),
                    ("dmrs_first", record(GRID_RES, dmrs=(0, 7), hopping=True, reserved=(20, 25),
                                          csi1=(500, 35), csi2=(40, 45))),
                    ("odd", record(GRID_RES[:13], dmrs=(1, 8), hopping=True, reserved=(20, 25), csi1=(30, 35),
                                   csi2=(40, 45)))):
        limits(name, r, [("reserved", 1), ("csi1", 1), ("csi2", 1)])

    # Hops without l1: no DMRS symbol, or DMRS only on the hop's last symbol
    for name, dmrs in (("no_dmrs", (2,)), ("dmrs_last", (2, 13))):
        r = record(GRID_RES, dmrs=dmrs, hopping=True, reserved=(20, 0), csi1=(30, 35), csi2=(40, 45))
        cases.append(legal(f"{name}_hop1_reserved_0", r))
        cases.append(Case(f"{name}_hop1_reserved_1", fit_e(descriptor(), r), set_count(r, "reserved", 1, 1),
                          uci.ERR_UCI_FIT))
    r = record(GRID_RES, dmrs=(11,), hopping=True, csi1=(30, 35), csi2=(40, 45))
    cases.append(legal("no_dmrs_hop0_reserved_0", r))
    cases.append(Case("no_dmrs_hop0_reserved_1", fit_e(descriptor(), r), set_count(r, "reserved", 0, 1),
                      uci.ERR_UCI_FIT))

    # A hop 0 of DMRS symbols alone has no lcsi, so its CSI counts must be zero
    r = record([12, 12, 12, 12], dmrs=(0, 1), hopping=True, csi1=(0, 5), csi2=(0, 5))
    cases.append(legal("no_lcsi_hop0", r, descriptor(q=2, c=1, c_first=1)))
    for field in ("csi1", "csi2"):
        over = set_count(r, field, 0, 1)
        cases.append(Case(f"no_lcsi_hop0_{field}_1", fit_e(descriptor(q=2, c=1, c_first=1), r), over,
                          uci.ERR_UCI_FIT))

    # The specification's example of a spill: CSI part 1 of hop 0 takes
    # symbol 1 and RE 0 of symbol 3, so E = 60 at Q = 2
    example = descriptor(q=2, c=1, c_first=1, e_first=60)
    cases.append(Case("csi1_past_hop_example", example, SPILL_EXAMPLE, block.ERR_NONE))
    cases.append(Case("csi1_past_hop_example_over", example, set_count(SPILL_EXAMPLE, "csi1", 1, 12),
                      uci.ERR_UCI_FIT))

    # Every condition that can break alone does so in some case. Past condition 3 or 5, condition 4
    # or 6 breaks as well, because S1 or the CSI part 2 spill then exceeds the room left in hop 1.
    alone = {fit_failures(case.record)[0] for case in cases if len(fit_failures(case.record)) == 1}
    missing = {1, 2, 4, 6, 7, 8} - alone
    if missing:
        raise ValueError(f"no case breaks condition {sorted(missing)} alone")
    return cases


def ulsch_cases():
    cases = [legal("ulsch_exact", HOPPING)]
    for extra in (1, -1):
        cases.append(legal(f"ulsch_off_by_{extra}", HOPPING, extra=extra, intended=uci.ERR_UCI_ULSCH))
    # Bit 5 set leaves the reserved REs to the UL-SCH
    r = SMALL_ACK
    cases.append(legal("ulsch_reserved_kept", r))
    cases.append(legal("ulsch_reserved_taken", r, extra=-sum(r.reserved), intended=uci.ERR_UCI_ULSCH))
    # One block, all leading blocks, and no leading block with an unused E_first
    one = dataclasses.replace(HOPPING, csi2=[40, 0])
    cases.append(legal("ulsch_one_block", one, descriptor(q=8, c=1, c_first=1)))
    cases.append(legal("ulsch_all_leading", HOPPING, descriptor(c=4, c_first=4)))
    even = dataclasses.replace(HOPPING, csi2=[40, 45 + uci.ulsch_res(HOPPING) % 2])
    cases.append(legal("ulsch_no_leading", even, descriptor(c=2, c_first=0, e_first=5)))
    cases.append(legal("ulsch_no_leading_off", even, descriptor(c=2, c_first=0, e_first=5), extra=2,
                       intended=uci.ERR_UCI_ULSCH))
    # Widest sums: the largest grid at Q = 1, and 152 blocks
    full = record([3276] * 14)
    cases.append(legal("ulsch_full_grid", full, descriptor(q=1, c=1, c_first=1)))
    cases.append(legal("ulsch_full_grid_off", full, descriptor(q=1, c=1, c_first=1), extra=1,
                       intended=uci.ERR_UCI_ULSCH))
    many = record([3276] * 14, csi1=(45864 - 76 * 601, 0))
    cases.append(legal("ulsch_152_blocks", many, descriptor(q=1, c=152, c_first=76)))
    cases.append(legal("ulsch_152_blocks_off", many, descriptor(q=1, c=152, c_first=76), extra=-76,
                       intended=uci.ERR_UCI_ULSCH))
    for q in (2, 3, 6, 18, 24):
        cases.append(legal(f"ulsch_q{q}", HOPPING, descriptor(q=q)))
        cases.append(legal(f"ulsch_q{q}_off", HOPPING, descriptor(q=q), extra=1, intended=uci.ERR_UCI_ULSCH))
    return cases


def out_cases():
    cases = []
    total = uci.output_bytes(HOPPING, 32)

    def at(name, r, out, intended, d=None):
        cases.append(legal(name, dataclasses.replace(r, out_addr=out & 0xFF_FFFF_FFFF), d, intended=intended))

    at("out_at_base", HOPPING, RES_BASE, block.ERR_NONE)
    at("out_below_base", HOPPING, RES_BASE - 32, uci.ERR_UCI_OUT_RANGE)
    at("out_at_limit", HOPPING, RES_LIMIT - total, block.ERR_NONE)
    at("out_over_limit", HOPPING, RES_LIMIT - total + 32, uci.ERR_UCI_OUT_RANGE)
    at("out_misaligned_16", HOPPING, RES_BASE + 16, uci.ERR_UCI_OUT_RANGE)
    at("out_misaligned_1", HOPPING, RES_BASE + 1, uci.ERR_UCI_OUT_RANGE)
    at("out_bit_39_clear", HOPPING, RES_BASE ^ 1 << 39, uci.ERR_UCI_OUT_RANGE)
    at("out_bit_38_set", HOPPING, RES_BASE | 1 << 38, uci.ERR_UCI_OUT_RANGE)
    # An area that is not a whole number of beats, ending a few bytes short of or past the limit
    odd = dataclasses.replace(HOPPING, csi2=[41, 45])
    odd_total = uci.output_bytes(odd, 3)
    assert odd_total % 32
    last = (RES_LIMIT - odd_total) // 32 * 32
    at("out_odd_at_limit", odd, last, block.ERR_NONE, descriptor(q=3))
    at("out_odd_over_limit", odd, last + 32, uci.ERR_UCI_OUT_RANGE, descriptor(q=3))
    # The largest area a fitting record can have, about 2.7 MB
    largest = record([3276] * 14, dmrs=(0,), small_ack=True, reserved=(42588, 0), ack=(42588, 0), csi2=(42588, 0))
    largest_total = uci.output_bytes(largest, 32)
    at("out_largest_at_limit", largest, RES_LIMIT - largest_total, block.ERR_NONE)
    at("out_largest_over_limit", largest, RES_LIMIT - largest_total + 32, uci.ERR_UCI_OUT_RANGE)
    # No UCI RE at all
    empty = record(GRID_RES, dmrs=(2, 11), hopping=True)
    at("out_empty_at_limit", empty, RES_LIMIT, block.ERR_NONE)
    at("out_empty_past_limit", empty, RES_LIMIT + 32, uci.ERR_UCI_OUT_RANGE)
    return cases


def order_cases():
    cases = []
    fine = fit_e(descriptor(), HOPPING)
    bad_range = dataclasses.replace(HOPPING, symbols=15)
    cases.append(Case("record_error_beat_1", fine, HOPPING, uci.ERR_UCI_READ, rec_err=1))
    cases.append(Case("record_error_beat_2", fine, HOPPING, uci.ERR_UCI_READ, rec_err=2))
    cases.append(Case("record_error_over_range", fine, bad_range, uci.ERR_UCI_READ, rec_err=2))
    cases.append(Case("descriptor_error", fine, HOPPING, block.ERR_DESC_READ, desc_err=1))
    cases.append(Case("descriptor_error_beat_2", fine, HOPPING, block.ERR_DESC_READ, desc_err=2))
    no_blocks = dataclasses.replace(fine, c=0, c_first=0)
    cases.append(Case("no_ulsch", no_blocks, HOPPING, uci.ERR_NO_ULSCH))
    cases.append(Case("no_ulsch_over_graph", dataclasses.replace(no_blocks, zc=15), HOPPING, uci.ERR_NO_ULSCH))
    cases.append(Case("record_error_over_no_ulsch", no_blocks, HOPPING, uci.ERR_UCI_READ, rec_err=1))
    cases.append(Case("one_block", fit_e(descriptor(q=8, c=1, c_first=1), dataclasses.replace(HOPPING, csi2=[40, 0])),
                      dataclasses.replace(HOPPING, csi2=[40, 0]), block.ERR_NONE))
    cases.append(Case("graph_over_range", dataclasses.replace(fine, zc=15), bad_range, block.ERR_GRAPH))
    cases.append(Case("iter_over_range", dataclasses.replace(fine, iter_cap=0), bad_range, block.ERR_ITER))
    cases.append(Case("deadline_over_fit", fine, set_count(HOPPING, "csi1", 0, 5000), block.ERR_DEADLINE_RANGE,
                      deadline_ahead=-5))
    cases.append(Case("range_over_fit", fine, set_count(bad_range, "csi1", 0, 5000), uci.ERR_UCI_RANGE))
    cases.append(Case("fit_over_ulsch", fit_e(descriptor(), HOPPING, 1), set_count(HOPPING, "csi1", 0, 5000),
                      uci.ERR_UCI_FIT))
    cases.append(Case("ulsch_over_out", fit_e(descriptor(), HOPPING, 1),
                      dataclasses.replace(HOPPING, out_addr=RES_BASE + 1), uci.ERR_UCI_ULSCH))
    return cases


def random_cases(rng, count):
    """Records drawn over the whole field space, mostly legal, with the model's verdict."""
    cases = []
    while len(cases) < count:
        symbols = rng.randint(1, 14)
        hopping = symbols >= 2 and rng.random() < 0.5
        small_ack = rng.random() < 0.4
        data_res = [rng.choice((0, rng.randint(1, 300), rng.randint(1, 3276))) for _ in range(14)]
        dmrs = [l for l in range(14) if rng.random() < 0.2]
        r = record(data_res[:symbols], dmrs=dmrs, hopping=hopping, small_ack=small_ack)
        r = dataclasses.replace(r, data_res=data_res)
        counts = {"reserved": [0, 0], "ack": [0, 0], "csi1": [0, 0], "csi2": [0, 0]}
        for hop in range(len(r.hops())):
            from_l1, total = capacities(r, hop)
            counts["reserved"][hop] = rng.randint(0, min(from_l1, 200))
            counts["csi1"][hop] = rng.randint(0, max(0, min(total - counts["reserved"][hop], 300)))
            room = total - counts["csi1"][hop] - (0 if small_ack else counts["reserved"][hop])
            counts["csi2"][hop] = rng.randint(0, max(0, min(room, 300)))
            counts["ack"][hop] = rng.randint(0, counts["reserved"][hop]) if small_ack else 0
        r = dataclasses.replace(r, **counts)
        # One field in four pushed past its rule
        if rng.random() < 0.25:
            field = rng.choice(("reserved", "ack", "csi1", "csi2"))
            r = set_count(r, field, rng.randrange(2), getattr(r, field)[0] + rng.randint(1, 400))
        if rng.random() < 0.05:
            r = dataclasses.replace(r, data_res=[rng.choice((3276, 3277, 4095)) if l == rng.randrange(14) else m
                                                 for l, m in enumerate(r.data_res)])
        q = rng.choice(sorted(SHAPES))
        c = rng.randint(1, 4)
        ulsch = uci.ulsch_res(r)
        if ulsch < c or ulsch * q > 65535 * c:
            continue
        d = descriptor(q=q, c=c, c_first=rng.randint(1, c))
        try:
            d = fit_e(d, r, rng.choice((0, 0, 0, 1, -1)))
        except ValueError:
            continue
        if max(d.e_first, d.e_rest) > 65535 or min(d.e_first, d.e_rest) <= 0:
            continue
        total = uci.output_bytes(r, q)
        out = rng.choice((RES_BASE, (RES_LIMIT - total) // 32 * 32, (RES_LIMIT - total) // 32 * 32 + 32,
                          RES_BASE + 32 * rng.randint(0, 64)))
        cases.append(Case(f"random_{len(cases)}", d, dataclasses.replace(r, out_addr=out & 0xFF_FFFF_FFFF)))
    return cases


def record_words(r):
    words = list(int.from_bytes(uci.pack_record(r)[4 * i:4 * i + 4], "little") for i in range(16))
    for index, junk in RECORD_JUNK.items():
        words[index] |= junk
    if uci.parse_record(words) != dataclasses.replace(r, data_res=[m & 0xFFF for m in r.data_res]):
        raise ValueError(f"ignored bits change the record: {r}")
    return words


def write(path, cases):
    lines = [f"window {UE} {SB_BASE:x} {SB_LIMIT:x} {RES_BASE:x} {RES_LIMIT:x}"]
    counts = {}
    for index, case in enumerate(cases):
        if in_range(case.record) and len({uci.fits(case.record), not fit_failures(case.record),
                                          fits_by_placement(case.record)}) > 1:
            raise ValueError(f"{case.name}: the model's fit, the fit conditions and the placement disagree")
        d = dataclasses.replace(case.desc, sw_tag=0x5000 + index, uci_addr=RECORD_REGION + 64 * index)
        code = expected(dataclasses.replace(case, desc=d))
        if case.intended is not None and code != case.intended:
            raise ValueError(f"{case.name}: the model gives 0x{code:02x}, the case is meant for 0x{case.intended:02x}")
        counts[code] = counts.get(code, 0) + 1
        raw = block.pack_descriptor(d)
        desc_words = [int.from_bytes(raw[4 * i:4 * i + 4], "little") for i in range(16)]
        # Ignored bits of words 14 and 15 set
        desc_words[14] |= 0x3E
        desc_words[15] |= 0xABCDEF00
        fields = [case.name, f"{code:x}", str(case.desc_err), str(case.rec_err), str(case.deadline_ahead)]
        fields += [f"{w:x}" for w in desc_words] + [f"{w:x}" for w in record_words(case.record)]
        lines.append(" ".join(fields))
    path.write_text("\n".join(lines) + "\n")
    return counts


def main():
    out = pathlib.Path(sys.argv[1])
    build = sys.argv[2]
    rng = random.Random(SEEDS[build])
    rules = range_cases() + fit_cases() + ulsch_cases() + out_cases() + order_cases()
    counts = write(out / "uci_rules.txt", rules)
    print("rules:", len(rules), "cases,", ", ".join(f"0x{code:02x}: {n}" for code, n in sorted(counts.items())))
    mixed = random_cases(rng, 120)
    counts = write(out / "uci_random.txt", mixed)
    print("random:", len(mixed), "cases,", ", ".join(f"0x{code:02x}: {n}" for code, n in sorted(counts.items())))


if __name__ == "__main__":
    main()
