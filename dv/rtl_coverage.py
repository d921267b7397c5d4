#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the RTL from the unit and top-level testbenches."""

import argparse
import collections
import concurrent.futures
import heapq
import os
import pathlib
import re
import shlex
import subprocess
import sys
import time

from run_tests import BUILDS, ROOT, TIMES, excused, known_times, longest_first, passed_cases, read_known, read_list, rtl_files, run_limited

TARGET = 90.0
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.txt"
COVER_POINTS = ROOT / "dv" / "cover_points.txt"
LEFT_OUT = ROOT / "dv" / "coverage_left_out.txt"
COVER_DIR = "dv/cover/"
Bench = collections.namedtuple("Bench", "name top build sources runs")
Run = collections.namedtuple("Run", "name build gen gen_args plusargs")


# Why a top-level case is left out: its points are all reached by the runs that are kept, or it does not
# finish under the coverage simulator
LEFT_OUT_KINDS = ("reached", "unfinished")


def read_left_out(every_case):
    """Names of the top-level cases to leave out. Every case but the unfinished ones runs with every_case."""
    left_out = set()
    for line in read_list(LEFT_OUT):
        fields = line.split()
        if len(fields) < 3 or fields[1] not in LEFT_OUT_KINDS:
            raise ValueError(f"{LEFT_OUT.name}: needs case, {' or '.join(LEFT_OUT_KINDS)} and reason: {line!r}")
        if fields[1] == "unfinished" or not every_case:
            left_out.add(fields[0])
    return left_out


def benches(every_case=False):
    """One build per testbench and build, with the runs that use it."""
    found = []
    top_dir = ROOT / "dv" / "top"
    left_out = read_left_out(every_case)
    cases = [line.split() for line in read_list(top_dir / "cases.txt")]
    for build in BUILDS:
        runs = [Run(f"top-{c[0]}-{build}", build, top_dir / "gen.py", [c[0]], [f"+case={c[0]}"]) for c in cases
                if build in (c[1:] or BUILDS) and c[0] not in left_out]
        if runs:
            found.append(Bench(f"top-{build}", "tb_top", build, [str(p) for p in sorted(top_dir.glob("*.sv"))], runs))
    for unit_dir in sorted((ROOT / "dv" / "unit").glob("*")):
        unit = unit_dir.name
        if not (unit_dir / f"tb_{unit}.sv").exists():
            continue
        gen = unit_dir / "gen.py" if (unit_dir / "gen.py").exists() else None
        sources = [str(ROOT / extra) for extra in read_list(unit_dir / "files.f")] + [str(p) for p in sorted(unit_dir.glob("*.sv"))]
        for build in read_list(unit_dir / "builds") or BUILDS:
            runs = [Run(f"unit-{unit}-{build}", build, gen, [], [])]
            runs += [Run(f"unit-{unit}_{case}-{build}", build, gen, [], [f"+case={case}"]) for case in read_list(unit_dir / "cases")]
            found.append(Bench(f"{unit}-{build}", f"tb_{unit}", build, sources, runs))
    return found


def logged(command, log, cwd):
    """Runs a command with its output appended to a log, and returns True when it exits 0."""
    with log.open("a") as log_file:
        log_file.write("$ " + " ".join(command) + "\n")
        log_file.flush()
        return run_limited(command, log_file, cwd).returncode == 0


# Every testbench links the same simulator runtime. This one is built ahead of
# them so that the compiler cache holds the runtime when they start, and none of
# them compiles it again.
WARM_UP = """module warm_up;
  logic clk = 1'b0;
  int count = 0;
  covergroup count_cg @(posedge clk);
    coverpoint count;
  endgroup
  count_cg group = new;
  always #1 clk = ~clk;
  always @(posedge clk) count <= count + 1;
  initial begin
    assert (count == 0);
    #10 $finish;
  end
endmodule
"""


def warm_up(args):
    """Builds a small testbench with the coverage options, which puts the runtime into the compiler cache."""
    start = time.time()
    work = args.out / "build" / "warm_up"
    work.mkdir(parents=True, exist_ok=True)
    source = work / "warm_up.sv"
    source.write_text(WARM_UP)
    log = work / "build.log"
    log.unlink(missing_ok=True)
    jobs = min(args.build_jobs, args.jobs)
    command = args.build_cmd.format(top="warm_up", dir=work / "obj", jobs=jobs, files=str(source))
    passed = logged(shlex.split(command), log, ROOT)
    return passed, f"{os.path.relpath(log, ROOT)}, {time.time() - start:.0f} s"


def build_bench(args, bench):
    start = time.time()
    work = args.out / "build" / bench.name
    work.mkdir(parents=True, exist_ok=True)
    log = work / "build.log"
    log.unlink(missing_ok=True)
    files = rtl_files(bench.build) + list(dict.fromkeys(bench.sources))
    command = args.build_cmd.format(top=bench.top, dir=work / "obj", jobs=min(args.build_jobs, args.jobs), files=" ".join(files))
    binary = work / "obj" / "sim"
    binary.unlink(missing_ok=True)
    passed = logged(shlex.split(command), log, ROOT) and binary.exists()
    seconds = time.time() - start
    return passed, binary, f"{os.path.relpath(log, ROOT)}, {seconds:.0f} s", seconds


def run_case(args, run, binary):
    start = time.time()
    work = args.out / "run" / run.name
    work.mkdir(parents=True, exist_ok=True)
    log = work / "log.txt"
    data = work / "coverage.dat"
    log.unlink(missing_ok=True)
    data.unlink(missing_ok=True)
    cases = work
    if run.gen is not None and run.name in args.passed:
        cases = args.cases / run.name
        with log.open("a") as log_file:
            log_file.write(f"cases of {cases}\n")
    elif run.gen is not None and not logged([sys.executable, str(run.gen), str(work), run.build] + run.gen_args, log, ROOT):
        return False, data, f"{os.path.relpath(log, ROOT)}, case generation failed", time.time() - start
    plusargs = " ".join([f"+cases={cases}"] + run.plusargs)
    command = args.run_cmd.format(binary=binary, seed=args.seed, data=data, plusargs=plusargs)
    status = logged(shlex.split(command), log, work)
    notes = re.compile(args.run_notes)
    lines = [line for line in log.read_text(errors="replace").splitlines() if line.strip() and not notes.match(line)]
    passed = status and bool(lines) and "PASS" in lines[-1] and not any("FAIL" in line for line in lines)
    seconds = time.time() - start
    return passed, data, f"{os.path.relpath(log, ROOT)}, {seconds:.0f} s", seconds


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


def read_table(path, what):
    """Rows of a file of three fields separated by '|'. A row without all three is an error."""
    rows = []
    for line in read_list(path):
        fields = [field.strip() for field in line.split("|")]
        if len(fields) != 3 or not all(fields):
            raise ValueError(f"{path.name}: needs {what}: {line!r}")
        rows.append(tuple(fields))
    return rows


def is_rtl(name):
    return name.startswith("rtl/") and name.endswith(".sv") and not name.endswith("_chk.sv")


def excluded_points(points, exclusions, failures):
    """Points left out by the exclusions, and per exclusion whether it matched any."""
    excluded = set()
    matched_any = []
    for name, text, _ in exclusions:
        path = ROOT / name
        if not path.exists():
            failures.append(f"exclusion names a missing file: {name}")
            matched_any.append(False)
            continue
        source = path.read_text().splitlines()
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
        excluded.update(matched)
        matched_any.append(bool(matched))
    return excluded, matched_any


def report_build(args, build, points, exclusions, failures, unreached):
    """Prints per-file and total figures of one build, and returns whether each exclusion matched."""
    excluded, matched_any = excluded_points(points, exclusions, failures)
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(lambda: [0, 0])
    missed = collections.defaultdict(list)
    for key, (count, span) in sorted(points.items()):
        name, line, _, kind, comment = key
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

    print(f"\n{build} build")
    print(f"{'file':34s} {'lines':>16s} {'branches':>16s}")
    totals = [0, 0, 0, 0]
    for name in sorted(set(lines) | set(branches)):
        line_hit, line_total = sum(lines[name].values()), len(lines[name])
        branch_hit, branch_total = branches[name]
        totals = [a + b for a, b in zip(totals, (line_hit, line_total, branch_hit, branch_total))]
        print(f"{name:34s} {line_hit:5d}/{line_total:<5d}{percent(line_hit, line_total):5.1f}% "
              f"{branch_hit:5d}/{branch_total:<5d}{percent(branch_hit, branch_total):5.1f}%")
        missed[name] = [f"{n}:line" for n, hit in sorted(lines[name].items()) if not hit] + missed[name]
    line_cov, branch_cov = percent(totals[0], totals[1]), percent(totals[2], totals[3])

    # Files that no run reached: a module instantiated nowhere is reported, one with logic fails
    unseen = [path for path in sorted((ROOT / "rtl").glob("*.sv")) if is_rtl(f"rtl/{path.name}") and f"rtl/{path.name}" not in lines
              and f"rtl/{path.name}" not in branches]
    sources = {path.stem: re.sub(r"//.*", "", path.read_text()) for path in (ROOT / "rtl").glob("*.sv") if is_rtl(f"rtl/{path.name}")}
    unused = []
    for path in unseen:
        is_module = re.search(r"^\s*module\b", sources[path.stem], re.M)
        if is_module and not any(re.search(rf"^\s*{path.stem}\b", text, re.M) for stem, text in sources.items() if stem != path.stem):
            unused.append(path.name)
        elif re.search(r"^\s*always", sources[path.stem], re.M):
            unreached.setdefault(f"rtl/{path.name}", []).append(build)
    print(f"files without coverage points: {' '.join(p.name for p in unseen if p.name not in unused) or 'none'}")
    print(f"of these, not instantiated in the design: {' '.join(unused) or 'none'}")
    print(f"{'total':34s} {totals[0]:5d}/{totals[1]:<5d}{line_cov:5.1f}% {totals[2]:5d}/{totals[3]:<5d}{branch_cov:5.1f}%")
    print(f"{len(excluded)} points excluded by {EXCLUSIONS.relative_to(ROOT)}")

    with (args.out / f"missed-{build}.txt").open("w") as missed_file:
        for name in sorted(missed):
            if missed[name]:
                missed_file.write(f"{name}: {' '.join(missed[name])}\n")

    if totals[1] == 0 or totals[3] == 0:
        failures.append(f"{build} build: no RTL line or branch points in the coverage data")
    if line_cov < TARGET:
        failures.append(f"{build} build: line coverage {line_cov:.1f}% is below {TARGET:.0f}%")
    if branch_cov < TARGET:
        failures.append(f"{build} build: branch coverage {branch_cov:.1f}% is below {TARGET:.0f}%")
    print(f"{build} build: {line_cov:.1f}% of lines and {branch_cov:.1f}% of branches, target {TARGET:.0f}% each")
    return matched_any


def report_covers(per_build, known, failures):
    """Checks the listed cover points against the user points of every build, and every user point against the list."""
    listed = {}
    for name, where, _ in read_table(COVER_POINTS, "name | file | what it shows"):
        if name in listed:
            raise ValueError(f"{COVER_POINTS.name}: {name} is listed twice")
        listed[name] = where

    counts = collections.defaultdict(lambda: {build: 0 for build in per_build})
    for build, points in per_build.items():
        for (name, _, _, kind, comment), (count, _) in points.items():
            if kind == "user":
                counts[(name, comment)][build] += count

    print(f"\ncover points{'':28s}" + "".join(f"{build:>12s}" for build in per_build))
    hit = 0
    for name, where in listed.items():
        found = counts.get((where, name))
        if found is None:
            failures.append(f"cover point {name} is not in the coverage data of {where}")
            print(f"{'missing':>10s}  {name}")
            continue
        total = sum(found.values())
        state = "hit" if total else ("known" if f"cover-{name}" in known else "MISSED")
        print(f"{state:>10s}  {name:28s}" + "".join(f"{found[build]:12d}" for build in per_build))
        if total:
            hit += 1
        elif state != "known":
            failures.append(f"cover point never hit: {name} ({where})")

    # Points outside the list: our own must be listed, and every other one must be hit
    for (name, comment), found in sorted(counts.items()):
        if (name, comment) in {(where, point) for point, where in listed.items()}:
            continue
        if name.startswith(COVER_DIR):
            failures.append(f"cover point {comment} of {name} is not listed in {COVER_POINTS.name}")
        elif sum(found.values()) == 0:
            failures.append(f"cover point never hit: {name} {comment}")
    print(f"{hit} of {len(listed)} listed cover points hit")


def schedule(args, found, known):
    """Builds and runs on a fixed number of cores. A build takes as many as it has compile jobs, a run one.
    Runs go ahead of builds, so the runs of a finished build never queue behind later builds, and the
    longest runs of a build go first."""
    failures, data, results, expected = [], collections.defaultdict(list), {}, set()
    ready, order, free = [], 0, args.jobs
    times = known_times(args.out)
    for bench in found:
        heapq.heappush(ready, (1, order, bench))
        order += 1
    running = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs + 1) as pool:
        while ready or running:
            while ready:
                _, _, item = ready[0]
                cores = min(args.build_jobs, args.jobs) if isinstance(item, Bench) else 1
                if cores > free:
                    break
                heapq.heappop(ready)
                free -= cores
                if isinstance(item, Bench):
                    running[pool.submit(build_bench, args, item)] = (item, cores)
                else:
                    run, binary = item
                    running[pool.submit(run_case, args, run, binary)] = (run, cores)
            done, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                item, cores = running.pop(future)
                free += cores
                try:
                    passed, result, log, seconds = future.result()
                except (subprocess.TimeoutExpired, OSError) as error:
                    passed, result, log, seconds = False, None, f"{type(error).__name__}", 0.0
                if isinstance(item, Bench):
                    print(f"{'built' if passed else 'FAIL':14s} build {item.name}  ({log})", flush=True)
                    if not passed:
                        failures.append(f"build {item.name} failed")
                        for run in item.runs:
                            if args.only in run.name:
                                results[run.name] = False
                        continue
                    runs = {run.name: run for run in item.runs if args.only in run.name}
                    for name in longest_first(list(runs), times):
                        heapq.heappush(ready, (0, order, (runs[name], result)))
                        order += 1
                    continue

                # Only passing runs are merged
                results[item.name] = passed
                times[item.name] = seconds
                if not passed and excused(known.get(item.name), args.out / "run" / item.name / "log.txt", re.compile(args.failure_lines),
                                          re.compile(args.run_notes)):
                    expected.add(item.name)
                state = "pass" if passed else ("known failure" if item.name in expected else "FAIL")
                print(f"{state:14s} {item.name}  ({log})", flush=True)
                if passed and result.exists():
                    data[item.build].append(result)
                elif passed:
                    failures.append(f"{item.name} wrote no coverage data")
                elif item.name not in expected:
                    failures.append(f"{item.name} failed")
    (args.out / TIMES).write_text("".join(f"{name} {seconds:.1f}\n" for name, seconds in sorted(times.items())))
    return failures, data, results, expected


def merge_build(args, build, inputs):
    """Merges and annotates one build's data, and returns its points or the reason it has none."""
    merged = args.out / f"coverage-{build}.dat"
    log = args.out / f"merge-{build}.log"
    merged.unlink(missing_ok=True)
    log.unlink(missing_ok=True)
    if not inputs:
        return None, f"{build} build: no coverage data to merge"
    if not logged(shlex.split(args.merge_cmd.format(output=merged, inputs=" ".join(map(str, inputs)))), log, ROOT):
        return None, f"{build} build: merge failed, see {os.path.relpath(log, ROOT)}"
    if not logged(shlex.split(args.annotate_cmd.format(dir=args.out / f"annotate-{build}", data=merged)), log, ROOT):
        return None, f"{build} build: annotation failed, see {os.path.relpath(log, ROOT)}"
    return read_points(merged), None


def choose(args, found, data):
    """Prints a small set of top-level cases whose passing runs, with those of the unit testbenches, reach every
    point that the passing runs of this invocation reached. The cases are picked greedily by the points they add
    per second of run time."""
    times = known_times(args.out)
    points = {}
    for inputs in data.values():
        for path in inputs:
            name = path.parent.name
            points[name] = {key for key, (count, _) in read_points(path).items() if count > 0 and (is_rtl(key[0]) or key[3] == "user")}
    runs = {run.name: (bench.build, run) for bench in found for run in bench.runs if run.name in points}
    needed = {}
    for build in BUILDS:
        reached = [points[name] for name, (run_build, _) in runs.items() if run_build == build]
        kept = [points[name] for name, (run_build, run) in runs.items() if run_build == build and not name.startswith("top-")]
        needed[build] = set().union(*reached) - set().union(*kept)
    cases = collections.defaultdict(list)
    for name, (build, run) in runs.items():
        if name.startswith("top-"):
            cases[run.gen_args[0]].append((build, name))

    def gain(case):
        return sum(len(points[name] & needed[build]) for build, name in cases[case])

    picked = []
    while any(needed.values()):
        case = max(cases, key=lambda case: gain(case) / max(sum(times.get(name, 60.0) for _, name in cases[case]), 1.0))
        if gain(case) == 0:
            break
        for build, name in cases[case]:
            needed[build] -= points[name]
        picked.append(case)
    seconds = sum(times.get(name, 0.0) for case in picked for _, name in cases[case])
    print(f"\n{len(picked)} of {len(cases)} top-level cases reach every point of this run, in {seconds:.0f} s of runs:")
    print(" ".join(sorted(picked)))


def main():
    parser = argparse.ArgumentParser()
    for option in ("build-cmd", "run-cmd", "run-notes", "merge-cmd", "annotate-cmd"):
        parser.add_argument(f"--{option}", required=True)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--build-jobs", type=int, default=4)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--only", default="")
    parser.add_argument("--failure-lines", default=r"FAIL|\bERROR\b", help="lines of a log that report a failure, the simulator's own included")
    parser.add_argument("--cases", type=pathlib.Path, help="output folder of a test run whose generated cases are used "
                        "where that run passed on the same sources")
    parser.add_argument("--every-case", action="store_true", help="run the top-level cases left out as reached, too")
    parser.add_argument("--choose", action="store_true", help="print a small set of top-level cases that reach every point")
    args = parser.parse_args()
    args.out = (ROOT / args.out).resolve()
    args.passed = set()
    if args.cases is not None:
        args.cases = (ROOT / args.cases).resolve()
        args.passed = passed_cases(args.cases, ROOT)
        print(f"{len(args.passed)} passing runs of {os.path.relpath(args.cases, ROOT)} lend their generated cases")
    args.out.mkdir(parents=True, exist_ok=True)
    start = time.time()

    try:
        known = read_known()
    except ValueError as error:
        print(f"FAIL: {error}")
        return 1
    try:
        found = [bench for bench in benches(args.every_case) if any(args.only in run.name for run in bench.runs)]
    except ValueError as error:
        print(f"FAIL: {error}")
        return 1
    warmed, log = warm_up(args)
    print(f"{'built' if warmed else 'FAIL':14s} build warm_up  ({log})", flush=True)
    if warmed:
        failures, data, results, expected = schedule(args, found, known)
    else:
        failures, data, results, expected = ["the runtime build failed"], collections.defaultdict(list), {}, set()
    run_time = time.time() - start

    # Merge, annotate and report each build
    per_build = {}
    try:
        exclusions = read_table(EXCLUSIONS, "file | source text | reason")
    except ValueError as error:
        failures.append(str(error))
        exclusions = []
    matched = [False] * len(exclusions)
    unreached = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(BUILDS)) as pool:
        merges = {build: pool.submit(merge_build, args, build, data[build]) for build in BUILDS}
    for build in BUILDS:
        try:
            points, problem = merges[build].result()
            if problem:
                failures.append(problem)
                continue
            per_build[build] = points
            matched = [a or b for a, b in zip(matched, report_build(args, build, points, exclusions, failures, unreached))]
        except (subprocess.TimeoutExpired, OSError, ValueError, KeyError) as error:
            failures.append(f"{build} build: coverage report: {error}")
    # A file whose procedural code sits in a generate branch of one build only (the result arbiter has
    # none with one slice) must be reached in the other build
    for name, builds in sorted(unreached.items()):
        if len(builds) == len(BUILDS):
            failures.append(f"{name} has procedural code but no passing run of any build reached it")
        else:
            print(f"note: {name} has no coverage points in the {' and '.join(builds)} build, and is reached in the other")
    if len(per_build) == len(BUILDS):
        for (name, text, _), used in zip(exclusions, matched):
            if not used:
                failures.append(f"exclusion matches no coverage point in any build: {name} | {text}")
    try:
        report_covers(per_build, known, failures)
    except (OSError, ValueError) as error:
        failures.append(f"cover points: {error}")
    if args.choose:
        try:
            choose(args, found, data)
        except (OSError, ValueError, KeyError) as error:
            failures.append(f"case choice: {error}")

    # Closing lines in the test runner's form, so that the runs also count as the test list's second simulator
    failed = [name for name, passed in results.items() if not passed and name not in expected]
    for name in sorted(name for name, passed in results.items() if passed and name in known):
        print(f"note: {name} is listed as a known failure but passed")
    print(f"\n{sum(len(inputs) for inputs in data.values())} runs merged; builds and runs took {run_time:.0f} s, "
          f"the whole coverage run {time.time() - start:.0f} s")
    print(f"{len(results)} tests in {run_time:.0f} s: {len(results) - len(failed) - len(expected)} passed, "
          f"{len(expected)} known failures, {len(failed)} failed")
    for failure in failures:
        print(f"FAIL: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
