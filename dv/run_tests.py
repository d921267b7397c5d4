#!/usr/bin/env python3
"""Runs the unit, top-level and model tests in parallel and summarizes them."""

import argparse
import collections
import concurrent.futures
import hashlib
import pathlib
import re
import resource
import shlex
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
BUILDS = ("large", "small")

# Limits of one step of a test. The CPU-time limit is the one that ends a long run, because it holds
# whatever else shares the cores. The wall-clock limit only catches a step that waits without running.
CPU_LIMIT_S = 1800
TIMEOUT_S = 4 * CPU_LIMIT_S


def cpu_limit():
    """Run in the child before it starts: it gets SIGXCPU at the CPU-time limit and SIGKILL a little later."""
    resource.setrlimit(resource.RLIMIT_CPU, (CPU_LIMIT_S, CPU_LIMIT_S + 30))


def run_limited(command, log_file, cwd):
    """A step of a test under both limits, with a line in its log when the CPU-time limit ended it."""
    result = subprocess.run(command, cwd=cwd, stdout=log_file, stderr=subprocess.STDOUT, timeout=TIMEOUT_S, preexec_fn=cpu_limit)
    if result.returncode == -signal.SIGXCPU:
        log_file.write(f"FAIL: ended at the CPU-time limit of {CPU_LIMIT_S} s\n")
    return result

# Figures of one build against another, each from the two runs of the same
# invocation: check name -> (test, reference test, figure, least ratio)
RATIOS = {
    "ratio-cap8": ("top-cap8_ratio-large", "top-cap8_ratio-large_one", "cap8_code_blocks", 1.7),
    "ratio-cap8_wide": ("top-cap8_ratio_wide-large", "top-cap8_ratio_wide-large_one", "cap8_code_blocks", 1.7),
    "ratio-throughput": ("top-throughput-large", "top-throughput-large_one", "throughput_all", 1.0),
    "ratio-retx_sb4-large": ("top-throughput_retx_sb4-large", "top-throughput_retx-large", "throughput_retx_mix", 1.0),
    "ratio-retx_sb4-small": ("top-throughput_retx_sb4-small", "top-throughput_retx-small", "throughput_retx_mix", 1.0),
}
FIGURE = re.compile(r"^figure (\S+) ([0-9.]+)")

# A testbench's closing line. A run whose log has none did not reach its end (a crash, a watchdog, a time-out,
# too many errors), and no entry of the known-failure list excuses it.
CLOSING = re.compile(r"^PASS\b|^FAIL: \d+ errors$")
KNOWN = ROOT / "dv" / "known_failures.txt"

# An entry of the known-failure list: the failure it excuses, as a regular expression that every failure
# line of the run must match (an assertion's name, a check's message or a figure's label), and its reason.
# An entry without one names no test run (a cover point or a weakness) and excuses no failed run.
Known = collections.namedtuple("Known", "label reason")

# Tests that run longest go first, so that none of them starts near the end.
# The times of dv/test_times.txt order a fresh clone, a run's own times, kept
# in its output folder, take over from them, and this list places a test that
# neither holds.
LONG_TESTS = ("bgpkg", "top-isolation", "unit-core-", "top-cap8_ratio-", "top-throughput", "top-utilization-", "top-weights", "model",
              "top-slices_", "top-deadline_all_contexts-", "top-random_mix-", "top-sweep-", "unit-tbcrc-", "top-eviction-", "unit-sched-",
              "top-multi_cb-")
TIMES = "times.txt"
KNOWN_TIMES = ROOT / "dv" / "test_times.txt"

# Each run leaves the verdict of every test and a digest of what it ran on, so
# that coverage and the test faults can take its generated cases and its
# verdicts for the same sources, seed and simulator instead of making them again
RESULTS = "results.txt"

# The simulator keeps each testbench's compiled image in this folder of the output folder
CACHE = "cache"

# A test is run by its function, and shares the compiled image of its testbench and build (bench) with the
# other tests of that bench
Test = collections.namedtuple("Test", "bench run")


def read_list(path):
    """Non-empty, non-comment lines of a text file."""
    if not path.exists():
        return []
    lines = []
    for line in path.read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            lines.append(line)
    return lines


def read_known(path=KNOWN):
    """Entries of the known-failure list by name. A line is 'NAME [LABEL] REASON' or, for an entry that is no
    test run, 'NAME REASON'."""
    known = {}
    for line in read_list(path):
        name, _, rest = line.partition(" ")
        rest = rest.strip()
        label = None
        if rest.startswith("["):
            end = rest.find("] ")
            if end < 0:
                raise ValueError(f"{path.name}: {name}: the label has no closing bracket")
            label = re.compile(rest[1:end])
            rest = rest[end + 2:].strip()
        known[name] = Known(label, rest)
    return known


def failure_records(lines, failure):
    """The failure lines of a log, each with the indented lines that continue it, split at the testbench's
    closing line: those before it, those after it, and whether there is one."""
    before, after, closed = [], [], False
    continued = False
    for line in lines:
        if line.startswith("$ "):
            continued = False
            continue
        records = after if closed else before
        if line[:1].isspace() and continued:
            records[-1] += " " + line.strip()
        elif not closed and CLOSING.search(line):
            closed = True
            continued = False
        elif failure.search(line):
            records.append(line.strip())
            continued = True
        else:
            continued = False
    return before, after, closed


def excused(entry, log, failure, notes=None, closing=True):
    """Whether a listed entry excuses a failed run: the run reached its closing line and every failure line
    before it matches the entry's label. What follows the closing line is the simulator's report of the
    testbench's closing $fatal, in as many lines as the simulator gives it, because the run ends there.
    Ratio checks have no testbench and no closing line (closing=False)."""
    if entry is None or entry.label is None or log is None or not log.exists():
        return False
    lines = [line for line in log.read_text(errors="replace").splitlines() if line.strip() and not (notes and notes.match(line))]
    before, after, closed = failure_records(lines, failure)
    if closing and not closed:
        return False
    if not closing:
        before += after
    return bool(before) and all(entry.label.search(record) for record in before)


def rtl_files(build):
    return ["-F", str(ROOT / "rtl" / f"ly_{build}.f"), "-F", str(ROOT / "rtl" / "ly_chk.f"), "-F", str(ROOT / "dv" / "cover" / "ly_cover.f")]


def sim_test(name, sim, build, top, sources, extra_files, gen, gen_args, plusargs, out, seed, cases_from=None):
    """A testbench run: optional case generation, then the simulator. Cases that an earlier run of the same
    test generated are read from there when a folder of such runs is given."""
    work = out / name
    work.mkdir(parents=True, exist_ok=True)
    log = work / "log.txt"
    cases = work
    if gen is not None and cases_from is not None and (cases_from / name).is_dir():
        cases = cases_from / name
        gen = None
    with log.open("w") as log_file:
        if cases != work:
            log_file.write(f"cases of {cases}\n")
        if gen is not None:
            command = [sys.executable, str(gen), str(work), build] + gen_args
            log_file.write("$ " + " ".join(command) + "\n")
            log_file.flush()
            result = run_limited(command, log_file, ROOT)
            if result.returncode != 0:
                return False, log
        files = rtl_files(build)
        for extra in extra_files:
            files.append(str(ROOT / extra))
        files += [str(source) for source in sources]
        args = [f"+cases={cases}"] + plusargs
        command = sim.format(files=" ".join(files), top=top, seed=seed, plusargs=" ".join(args), cache=out / CACHE)
        log_file.write("$ " + command + "\n")
        log_file.flush()
        result = run_limited(shlex.split(command), log_file, work)
    lines = [line for line in log.read_text().splitlines() if line.strip()]
    passed = result.returncode == 0 and bool(lines) and "PASS" in lines[-1] and not any("FAIL" in line for line in lines)
    return passed, log


def python_test(name, command, out):
    """A Python check that exits 0 only when it ran and passed."""
    work = out / name
    work.mkdir(parents=True, exist_ok=True)
    log = work / "log.txt"
    with log.open("w") as log_file:
        log_file.write("$ " + " ".join(command) + "\n")
        log_file.flush()
        result = run_limited(command, log_file, ROOT)
    return result.returncode == 0, log


def read_figure(log, name):
    """The last value the log gives for a figure, or None."""
    value = None
    if log.exists():
        for line in log.read_text().splitlines():
            match = FIGURE.match(line.strip())
            if match and match.group(1) == name:
                value = float(match.group(2))
    return value


def ratio_check(name, results, out):
    """Ratio of a figure between two runs of this invocation. A missing or failed run, or a figure that isn't
    in its log, fails the check."""
    test, reference, figure, least = RATIOS[name]
    work = out / name
    work.mkdir(parents=True, exist_ok=True)
    log = work / "log.txt"
    lines = []
    values = {}
    for run in (test, reference):
        if run not in results:
            lines.append(f"FAIL: {run} did not run in this invocation")
        elif not results[run]:
            lines.append(f"FAIL: {run} failed, so its figure does not count")
        else:
            values[run] = read_figure(out / run / "log.txt", figure)
            if values[run] is None:
                lines.append(f"FAIL: no figure {figure} in the log of {run}")
            else:
                lines.append(f"{run}: {figure} {values[run]:.1f}")
    passed = len(values) == 2 and None not in values.values()
    if passed:
        ratio = values[test] / values[reference] if values[reference] > 0 else 0.0
        passed = ratio >= least
        lines.append(f"ratio {ratio:.3f} (at least {least})")
        lines.append(f"figure {name} {ratio:.3f}")
        lines.append("PASS" if passed else f"FAIL: ratio {ratio:.3f} below {least}")
    log.write_text("\n".join(lines) + "\n")
    return passed, log


def read_times(path):
    """Seconds of each test in an earlier run, or nothing when there is none."""
    times = {}
    for line in read_list(path):
        name, _, seconds = line.partition(" ")
        try:
            times[name] = float(seconds)
        except ValueError:
            continue
    return times


def known_times(out):
    """Times of the committed table, updated by those of an earlier run in the output folder."""
    times = read_times(KNOWN_TIMES)
    times.update(read_times(out / TIMES))
    return times


def source_digest(root):
    """Digest of every file under rtl/ and dv/ of a tree, which the generated cases and the verdicts rest on."""
    digest = hashlib.sha256()
    for folder in ("rtl", "dv"):
        for path in sorted((root / folder).rglob("*")):
            if path.is_file() and "__pycache__" not in path.parts and path.name != "results.tsv":
                digest.update(str(path.relative_to(root)).encode() + b"\0" + path.read_bytes() + b"\0")
    return digest.hexdigest()


def run_header(root, sim, seed, gen_seed=None):
    header = {"digest": source_digest(root), "seed": str(seed), "sim": sim}
    if gen_seed is not None:
        header["gen_seed"] = str(gen_seed)
    return header


def read_results(out):
    """Header and verdicts of the runs kept in an output folder."""
    header, results = {}, {}
    for line in read_list(out / RESULTS):
        name, _, value = line.partition(" ")
        if name in ("digest", "seed", "sim", "gen_seed"):
            header[name] = value
        else:
            results[name] = value == "pass"
    return header, results


def write_results(out, header, results, rerun=()):
    """Keeps the verdicts of earlier runs under the same header and adds or replaces those of this run.
    Tests about to run again lose theirs first, since their folders are made anew."""
    kept, merged = read_results(out)
    if kept != header:
        merged = {}
    merged = {name: passed for name, passed in merged.items() if name not in rerun}
    merged.update(results)
    lines = [f"{name} {value}" for name, value in header.items()] + [f"{name} {'pass' if passed else 'fail'}" for name, passed in sorted(merged.items())]
    (out / RESULTS).write_text("\n".join(lines) + "\n")


def passed_cases(out, root):
    """Names of the tests that passed in an output folder on generated cases of the same sources as root.
    Cases drawn at another generator seed are not the test list's own, so they lend nothing."""
    header, results = read_results(out)
    if header.get("digest") != source_digest(root) or "gen_seed" in header:
        return set()
    return {name for name, passed in results.items() if passed}


def longest_first(names, times):
    """Known times first, longest ahead; then the listed long tests in their order; then the rest as collected."""
    def rank(item):
        index, name = item
        if name in times:
            return (0, -times[name], index)
        hint = next((n for n, prefix in enumerate(LONG_TESTS) if name.startswith(prefix)), None)
        return (1, hint, index) if hint is not None else (2, 0, index)
    return [name for _, name in sorted(enumerate(names), key=rank)]


def run_all(tests, times, jobs, timed):
    """Runs the tests on a number of workers and yields each name with its result as it ends. The first run of
    a bench compiles it into the simulator's cache, so the other runs of that bench wait for its shortest run,
    which starts ahead of every other test."""
    sizes = collections.Counter(test.bench for test in tests.values() if test.bench)
    leaders = {}
    for name in sorted(tests, key=lambda name: (name not in times, times.get(name, 0.0))):
        if sizes[tests[name].bench] > 1:
            leaders.setdefault(tests[name].bench, name)
    waiting = set(leaders)
    queue = list(leaders.values()) + [name for name in longest_first(list(tests), times) if name not in leaders.values()]
    running = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        while queue or running:
            for name in list(queue):
                if len(running) >= jobs:
                    break
                bench = tests[name].bench
                if bench in waiting and leaders[bench] != name:
                    continue
                queue.remove(name)
                running[pool.submit(timed, tests[name].run)] = name
            done, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                name = running.pop(future)
                waiting.discard(tests[name].bench)
                yield name, future.result()


def collect(args, out):
    tests = {}

    # Model and constant-table checks
    if (ROOT / "dv" / "model").is_dir():
        tests["model"] = Test(None, lambda: python_test("model", [sys.executable, "-m", "unittest", "discover", "-s", "dv/model", "-p", "test_*.py"], out))
    if (ROOT / "dv" / "tools" / "check_bg_pkg.py").exists():
        tests["bgpkg"] = Test(None, lambda: python_test("bgpkg", [sys.executable, "dv/tools/check_bg_pkg.py"], out))

    # Unit testbenches
    for unit_dir in sorted((ROOT / "dv" / "unit").glob("*")):
        unit = unit_dir.name
        bench = unit_dir / f"tb_{unit}.sv"
        if not bench.exists():
            continue
        builds = read_list(unit_dir / "builds") or list(BUILDS)
        extra = read_list(unit_dir / "files.f")
        gen = unit_dir / "gen.py"
        sources = sorted(path for path in unit_dir.glob("*.sv"))
        for build in builds:
            name = f"unit-{unit}-{build}"
            tests[name] = Test(f"{unit}-{build}", lambda n=name, b=build, s=sources, e=extra, g=gen, t=f"tb_{unit}": sim_test(
                n, args.sim, b, t, s, e, g if g.exists() else None, [], [], out, args.seed, args.cases))
            # Cases listed in a unit's cases file run on their own as unit-<unit>_<case>-<build>
            for case in read_list(unit_dir / "cases"):
                name = f"unit-{unit}_{case}-{build}"
                tests[name] = Test(f"{unit}-{build}", lambda n=name, b=build, s=sources, e=extra, g=gen, t=f"tb_{unit}", c=case: sim_test(
                    n, args.sim, b, t, s, e, g if g.exists() else None, [], [f"+case={c}"], out, args.seed, args.cases))

    # Top-level cases
    top_dir = ROOT / "dv" / "top"
    gen_seed = getattr(args, "gen_seed", None)
    seed_args = [] if gen_seed is None else [str(gen_seed)]
    for line in read_list(top_dir / "cases.txt"):
        fields = line.split()
        case = fields[0]
        builds = fields[1:] or list(BUILDS)
        sources = sorted(top_dir.glob("*.sv"))
        for build in builds:
            name = f"top-{case}-{build}"
            tests[name] = Test(f"top-{build}", lambda n=name, b=build, c=case, s=sources: sim_test(
                n, args.sim, b, "tb_top", s, [], top_dir / "gen.py", [c] + seed_args, [f"+case={c}"], out, args.seed, args.cases))
    return tests


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--gen-seed", type=int, help="seed of the generated top-level cases, added to the name and build")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--only", default="")
    parser.add_argument("--cases", type=pathlib.Path, help="output folder of an earlier run whose generated cases are used")
    parser.add_argument("--stop-at-failure", action="store_true", help="start no test after the first one that fails")
    parser.add_argument("--failure-lines", default=r"FAIL|\bERROR\b", help="lines of a log that report a failure, the simulator's own included")
    args = parser.parse_args()
    out = (ROOT / args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)

    known = read_known()
    failure = re.compile(args.failure_lines)

    tests = collect(args, out)
    ratios = {}
    if args.only:
        selected = {name for name in tests if args.only in name}
        # A ratio check comes with both of its runs, and a run with the checks it feeds
        for name, (test, reference, _, _) in RATIOS.items():
            if args.only in name or test in selected or reference in selected:
                ratios[name] = RATIOS[name]
                selected |= {run for run in (test, reference) if run in tests}
        tests = {name: run for name, run in tests.items() if name in selected}
    else:
        ratios = dict(RATIOS)
    if not tests:
        print("FAIL: no tests selected")
        return 1

    def timed(run):
        begin = time.time()
        try:
            passed, log = run()
        except subprocess.TimeoutExpired:
            passed, log = False, None
        return passed, log, time.time() - begin

    start = time.time()
    results = {}
    expected = set()
    header = run_header(ROOT, args.sim, args.seed, args.gen_seed)
    times = known_times(out)
    # A run on the cases of another folder has none of its own to offer
    if args.cases is None:
        write_results(out, header, {}, rerun=set(tests) | set(ratios))
    runs = run_all(tests, times, args.jobs, timed)
    for name, (passed, log, seconds) in runs:
        log = log or out / name / "log.txt"
        results[name] = passed
        times[name] = seconds
        if not passed and excused(known.get(name), log, failure):
            expected.add(name)
        state = "pass" if passed else ("known failure" if name in expected else "FAIL")
        print(f"{state:14s} {name}  ({log.relative_to(ROOT) if log.is_relative_to(ROOT) else log}, {seconds:.0f} s)", flush=True)
        if state == "FAIL" and args.stop_at_failure:
            break
    runs.close()
    if len(results) < len(tests):
        print(f"stopped at the first failure: {len(tests) - len(results)} tests not run")
    (out / TIMES).write_text("".join(f"{name} {seconds:.1f}\n" for name, seconds in sorted(times.items())))

    sims = dict(results)
    for name in ratios:
        passed, log = ratio_check(name, sims, out)
        results[name] = passed
        if not passed and excused(known.get(name), log, failure, closing=False):
            expected.add(name)
        state = "pass" if passed else ("known failure" if name in expected else "FAIL")
        print(f"{state:14s} {name}  ({log.relative_to(ROOT) if log.is_relative_to(ROOT) else log})", flush=True)
        for line in log.read_text().splitlines():
            print(f"               {line}")

    if args.cases is None:
        write_results(out, header, results)

    failed = [name for name, passed in results.items() if not passed and name not in expected]
    fixed = [name for name, passed in results.items() if passed and name in known]
    print(f"{len(results)} tests in {time.time() - start:.0f} s: {len(results) - len(failed) - len(expected)} passed, "
          f"{len(expected)} known failures, {len(failed)} failed")
    for name in fixed:
        print(f"note: {name} is listed as a known failure but passed")
    for name in sorted(name for name in failed if name in known):
        print(f"note: {name} is listed, but its run failed in a way that its entry does not name")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
