#!/usr/bin/env python3
"""Line and branch coverage of the RTL from the unit and top-level testbenches."""

import argparse
import collections
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time

from run_tests import BUILDS, ROOT, TIMEOUT_S, read_list, rtl_files

TARGET = 90.0
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.txt"
Bench = collections.namedtuple("Bench", "name top build sources runs")
Run = collections.namedtuple("Run", "name build gen gen_args plusargs")


def benches():
    """One build per testbench and build, with the runs that use it."""
    found = []
    top_dir = ROOT / "dv" / "top"
    cases = [line.split() for line in read_list(top_dir / "cases.txt")]
    for build in BUILDS:
        runs = [Run(f"top-{c[0]}-{build}", build, top_dir / "gen.py", [c[0]], [f"+case={c[0]}"]) for c in cases if build in (c[1:] or BUILDS)]
        if runs:
            found.append(Bench(f"top-{build}", "tb_top", build, [str(p) for p in sorted(top_dir.glob("*.sv"))], runs))
    for unit_dir in sorted((ROOT / "dv" / "unit").glob("*")):
        unit = unit_dir.name
        if not (unit_dir / f"tb_{unit}.sv").exists():
            continue
        gen = unit_dir / "gen.py" if (unit_dir / "gen.py").exists() else None
        sources = [str(ROOT / extra) for extra in read_list(unit_dir / "files.f")] + [str(p) for p in sorted(unit_dir.glob("*.sv"))]
        for build in read_list(unit_dir / "builds") or BUILDS:
            found.append(Bench(f"{unit}-{build}", f"tb_{unit}", build, sources, [Run(f"unit-{unit}-{build}", build, gen, [], [])]))
    return found


def logged(command, log, cwd):
    """Runs a command with its output appended to a log, and returns True when it exits 0."""
    with log.open("a") as log_file:
        log_file.write("$ " + " ".join(command) + "\n")
        log_file.flush()
        return subprocess.run(command, cwd=cwd, stdout=log_file, stderr=subprocess.STDOUT, timeout=TIMEOUT_S).returncode == 0


def build_bench(args, bench):
    start = time.time()
    work = args.out / "build" / bench.name
    work.mkdir(parents=True, exist_ok=True)
    log = work / "build.log"
    log.unlink(missing_ok=True)
    files = rtl_files(bench.build) + list(dict.fromkeys(bench.sources))
    command = args.build_cmd.format(top=bench.top, dir=work / "obj", files=" ".join(files))
    binary = work / "obj" / "sim"
    passed = logged(shlex.split(command), log, ROOT) and binary.exists()
    return passed, binary, f"{os.path.relpath(log, ROOT)}, {time.time() - start:.0f} s"


def run_case(args, run, binary):
    start = time.time()
    work = args.out / "run" / run.name
    work.mkdir(parents=True, exist_ok=True)
    log = work / "log.txt"
    data = work / "coverage.dat"
    log.unlink(missing_ok=True)
    data.unlink(missing_ok=True)
    if run.gen is not None and not logged([sys.executable, str(run.gen), str(work), run.build] + run.gen_args, log, ROOT):
        return False, data, f"{os.path.relpath(log, ROOT)}, case generation failed"
    plusargs = " ".join([f"+cases={work}"] + run.plusargs)
    command = args.run_cmd.format(binary=binary, seed=args.seed, data=data, plusargs=plusargs)
    status = logged(shlex.split(command), log, work)
    notes = re.compile(args.run_notes)
    lines = [line for line in log.read_text(errors="replace").splitlines() if line.strip() and not notes.match(line)]
    passed = status and bool(lines) and "PASS" in lines[-1] and not any("FAIL" in line for line in lines)
    return passed, data, f"{os.path.relpath(log, ROOT)}, {time.time() - start:.0f} s"


def read_points(path):
    """Coverage points of a data file, summed over instances: key -> [count, lines]."""
    points = {}
    for text in path.read_text(errors="replace").splitlines():
        if not text.strip() or text.startswith("#"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if not match:
            raise ValueError(f"{path}: unparsed line {text!r}")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        source = (ROOT / fields["f"]).resolve()
        name = str(source.relative_to(ROOT)) if source.is_relative_to(ROOT) else str(source)
        line = int(fields["l"])
        span = set()
        for part in fields.get("S", str(line)).split(","):
            first, _, last = part.partition("-")
            span.update(range(int(first), int(last or first) + 1))
        key = (name, line, fields.get("n", ""), fields["t"], fields.get("o", ""))
        entry = points.setdefault(key, [0, set()])
        entry[0] += int(match.group(2))
        entry[1] |= span
    return points


def read_exclusions():
    """Exclusions as (file, source text, reason). A line without all three is an error."""
    exclusions = []
    for line in read_list(EXCLUSIONS):
        fields = [field.strip() for field in line.split("|")]
        if len(fields) != 3 or not all(fields):
            raise ValueError(f"{EXCLUSIONS.name}: needs file | source text | reason: {line!r}")
        exclusions.append(tuple(fields))
    return exclusions


def is_rtl(name):
    return name.startswith("rtl/") and name.endswith(".sv") and not name.endswith("_chk.sv")


def report(args, points):
    """Prints per-file and total figures and returns the list of failures."""
    failures = []
    excluded = set()
    for name, text, reason in read_exclusions():
        source = (ROOT / name).read_text().splitlines()
        numbers = []
        for first, line in enumerate(source, 1):
            if text not in line:
                continue

            # A matched function header takes its whole body along
            last = first
            if re.match(r"\s*function\b", line):
                last = next((n for n in range(first, len(source) + 1) if "endfunction" in source[n - 1]), first)
            numbers.extend(range(first, last + 1))
        matched = [key for key in points if key[0] == name and key[1] in numbers and key[3] != "user"]
        if not matched:
            failures.append(f"exclusion matches no coverage point: {name} | {text}")
        excluded.update(matched)

    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(lambda: [0, 0])
    missed = collections.defaultdict(list)
    covers = []
    for key, (count, span) in sorted(points.items()):
        name, line, _, kind, comment = key
        if kind == "user":
            covers.append((name, line, comment, count))
        if not is_rtl(name) or key in excluded:
            continue
        # A line counts as hit only when every block holding it ran, as in the annotated sources
        if kind == "line":
            for number in span:
                lines[name][number] = lines[name].get(number, True) and count > 0
        elif kind == "branch":
            branches[name][0] += count > 0
            branches[name][1] += 1
            if count == 0:
                missed[name].append(f"{line}:{comment}")

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    print(f"\n{'file':34s} {'lines':>16s} {'branches':>16s}")
    totals = [0, 0, 0, 0]
    for name in sorted(set(lines) | set(branches)):
        line_hit, line_total = sum(lines[name].values()), len(lines[name])
        branch_hit, branch_total = branches[name]
        totals = [a + b for a, b in zip(totals, (line_hit, line_total, branch_hit, branch_total))]
        print(f"{name:34s} {line_hit:5d}/{line_total:<5d}{percent(line_hit, line_total):5.1f}% "
              f"{branch_hit:5d}/{branch_total:<5d}{percent(branch_hit, branch_total):5.1f}%")
        missed[name] = [f"{n}:line" for n, hit in sorted(lines[name].items()) if not hit] + missed[name]
    line_cov, branch_cov = percent(totals[0], totals[1]), percent(totals[2], totals[3])
    unseen = [path for path in sorted((ROOT / "rtl").glob("*.sv")) if is_rtl(f"rtl/{path.name}") and f"rtl/{path.name}" not in lines
              and f"rtl/{path.name}" not in branches]
    sources = {path.stem: re.sub(r"//.*", "", path.read_text()) for path in (ROOT / "rtl").glob("*.sv") if is_rtl(f"rtl/{path.name}")}
    unused = []
    for path in unseen:
        is_module = re.search(r"^\s*module\b", sources[path.stem], re.M)
        if is_module and not any(re.search(rf"^\s*{path.stem}\b", text, re.M) for stem, text in sources.items() if stem != path.stem):
            unused.append(path.name)
        elif re.search(r"^\s*always", sources[path.stem], re.M):
            failures.append(f"rtl/{path.name} has procedural code but no passing run reached it")
    print(f"files without coverage points: {' '.join(p.name for p in unseen if p.name not in unused)}")
    print(f"of these, not instantiated in the design: {' '.join(unused) or 'none'}")
    print(f"{'total':34s} {totals[0]:5d}/{totals[1]:<5d}{line_cov:5.1f}% {totals[2]:5d}/{totals[3]:<5d}{branch_cov:5.1f}%")
    print(f"{len(excluded)} points excluded by {EXCLUSIONS.relative_to(ROOT)}")

    with (args.out / "missed.txt").open("w") as missed_file:
        for name in sorted(missed):
            if missed[name]:
                missed_file.write(f"{name}: {' '.join(missed[name])}\n")

    print("\ncover points")
    for name, line, comment, count in covers:
        print(f"{count:10d}  {name}:{line} {comment}")
        if count == 0:
            failures.append(f"cover point never hit: {name}:{line} {comment}")
    if totals[1] == 0 or totals[3] == 0:
        failures.append("no RTL line or branch points in the coverage data")
    if line_cov < TARGET:
        failures.append(f"line coverage {line_cov:.1f}% is below {TARGET:.0f}%")
    if branch_cov < TARGET:
        failures.append(f"branch coverage {branch_cov:.1f}% is below {TARGET:.0f}%")
    return failures


def main():
    parser = argparse.ArgumentParser()
    for option in ("build-cmd", "run-cmd", "run-notes", "merge-cmd", "annotate-cmd"):
        parser.add_argument(f"--{option}", required=True)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--only", default="")
    args = parser.parse_args()
    args.out = (ROOT / args.out).resolve()
    args.out.mkdir(parents=True, exist_ok=True)
    start = time.time()

    known = {line.partition(" ")[0] for line in read_list(ROOT / "dv" / "known_failures.txt")}
    found = [bench for bench in benches() if any(args.only in run.name for run in bench.runs)]
    failures, data = [], []

    # Builds, each followed by its runs
    with concurrent.futures.ThreadPoolExecutor(max_workers=min(args.jobs, 4)) as pool:
        pending = {pool.submit(build_bench, args, bench): bench for bench in found}
        while pending:
            done, _ = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                item = pending.pop(future)
                try:
                    passed, result, log = future.result()
                except (subprocess.TimeoutExpired, OSError) as error:
                    passed, result, log = False, None, f"{type(error).__name__}"
                if isinstance(item, Bench):
                    print(f"{'built' if passed else 'FAIL':14s} build {item.name}  ({log})", flush=True)
                    if not passed:
                        failures.append(f"build {item.name} failed")
                        continue
                    for run in item.runs:
                        if args.only in run.name:
                            pending[pool.submit(run_case, args, run, result)] = run
                    continue
                # Only passing runs are merged
                state = "pass" if passed else ("known failure" if item.name in known else "FAIL")
                print(f"{state:14s} {item.name}  ({log})", flush=True)
                if passed and result.exists():
                    data.append(result)
                elif passed:
                    failures.append(f"{item.name} wrote no coverage data")
                elif item.name not in known:
                    failures.append(f"{item.name} failed")

    # Merge, annotate and report
    merged = args.out / "coverage.dat"
    merged.unlink(missing_ok=True)
    (args.out / "merge.log").unlink(missing_ok=True)
    if not data:
        failures.append("no coverage data to merge")
    elif not logged(shlex.split(args.merge_cmd.format(output=merged, inputs=" ".join(map(str, data)))), args.out / "merge.log", ROOT):
        failures.append(f"merge failed, see {args.out / 'merge.log'}")
    else:
        if not logged(shlex.split(args.annotate_cmd.format(dir=args.out / "annotate", data=merged)), args.out / "merge.log", ROOT):
            failures.append(f"annotation failed, see {args.out / 'merge.log'}")
        try:
            failures += report(args, read_points(merged))
        except (OSError, ValueError, KeyError) as error:
            failures.append(f"coverage report: {error}")

    print(f"\n{len(data)} runs merged, coverage run took {time.time() - start:.0f} s")
    for failure in failures:
        print(f"FAIL: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
