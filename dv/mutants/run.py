#!/usr/bin/env python3
"""Runs every fault of mutants.tsv on its own copy of rtl/ and dv/ against its test."""

import argparse
import importlib.util
import os
import pathlib
import queue
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
HERE = pathlib.Path(__file__).resolve().parent
COLUMNS = ("id", "unit", "file", "line", "class", "operator", "test", "status", "old", "new")
WAIVERS_MAX = 2
RUNNER_TIMEOUT_S = 1800

# Outcomes that count against the check
CANNOT_RUN = ("line gone", "build error", "timeout", "no test", "baseline fails", "not proved", "runner error")


def read_table(path):
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields[0] == "id":
            continue
        if len(fields) != len(COLUMNS):
            raise ValueError(f"{path.name}:{number}: {len(fields)} fields, expected {len(COLUMNS)}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def copy_tree(destination, revision):
    """rtl/ and dv/ of the work tree, or of a git revision when one is given."""
    if destination.exists():
        shutil.rmtree(destination)
    destination.mkdir(parents=True)
    if revision:
        archive = subprocess.run(["git", "archive", revision, "rtl", "dv"], cwd=ROOT, capture_output=True, check=True)
        subprocess.run(["tar", "-x", "-C", str(destination)], input=archive.stdout, check=True)
        return
    for folder in ("rtl", "dv"):
        shutil.copytree(ROOT / folder, destination / folder, ignore=shutil.ignore_patterns("__pycache__", "results.tsv"))


def apply(copy, row):
    """Puts the fault into the copy and returns the line it went on, or None when the line is gone.

    A line that moved since the draw is found by its whole text, as long as that
    text is on exactly one line of the file.
    """
    path = copy / row["file"]
    if not path.exists():
        return None
    lines = path.read_text().split("\n")
    number = int(row["line"])
    if not (0 < number <= len(lines) and lines[number - 1].strip() == row["old"]):
        matches = [index + 1 for index, line in enumerate(lines) if line.strip() == row["old"]]
        if len(matches) != 1:
            return None
        number = matches[0]
    line = lines[number - 1]
    lines[number - 1] = line[:len(line) - len(line.lstrip())] + row["new"]
    path.write_text("\n".join(lines))
    return number


def selected_benches(copy, test):
    """(unit folder, build) of every testbench whose runner name holds the test name."""
    spec = importlib.util.spec_from_file_location(f"runner_{id(copy)}", copy / "dv" / "run_tests.py")
    runner = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(runner)
    benches = []
    for unit_dir in sorted((copy / "dv" / "unit").glob("*")):
        if not (unit_dir / f"tb_{unit_dir.name}.sv").exists():
            continue
        for build in runner.read_list(unit_dir / "builds") or list(runner.BUILDS):
            if test in f"unit-{unit_dir.name}-{build}":
                benches.append((runner, unit_dir, build))
    return benches


def build_check(copy, test, elab, log):
    """Elaborates each selected testbench on the copy, so a fault that doesn't build is never a kill."""
    benches = selected_benches(copy, test)
    for runner, unit_dir, build in benches:
        files = runner.rtl_files(build)
        files += [str(copy / extra) for extra in runner.read_list(unit_dir / "files.f")]
        files += [str(source) for source in sorted(unit_dir.glob("*.sv"))]
        command = elab.format(files=" ".join(files), top=f"tb_{unit_dir.name}", seed=1, plusargs="")
        log.write(f"$ {command}\n")
        log.flush()
        code, _ = bounded(shlex.split(command), copy, 600, log)
        if code != 0:
            return False, len(benches)
    return True, len(benches)


def bounded(command, cwd, timeout, log):
    """Exit code and output of a command, or None when it runs past the wall-clock limit.

    The command gets a process group of its own, so a time-out stops the tools it started too.
    """
    process = subprocess.Popen(command, cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        log.write(f"stopped after {timeout} s\n")
        return None, ""
    log.write(output)
    return process.returncode, output


def run_test(copy, test, sim, failure_lines, seed, timeout, log, cases=None):
    """The test under the copy's own runner, on the cases of the baseline where they are given. One failing
    run kills a fault, so the runner starts no run after it."""
    command = [sys.executable, "dv/run_tests.py", "--sim", sim, "--failure-lines", failure_lines, "--jobs", "1", "--seed", str(seed), "--out",
               "build/test", "--only", test, "--stop-at-failure"] + (["--cases", str(cases)] if cases else [])
    log.write("$ " + shlex.join(command) + "\n")
    log.flush()
    return bounded(command, copy, timeout, log)


def prove(row, args, scratch, copy, log):
    """The equivalence proof of a surviving row, against an unchanged copy, where one is claimed. A row whose
    folder holds a proof task of its own (dv/mutants/<id>/<id>.sby) is proved by that task, on the unchanged
    copy, because the equivalence checker could not decide it."""
    original = scratch / f"{row['id']}-original"
    task = pathlib.Path("dv") / "mutants" / row["id"] / f"{row['id']}.sby"
    if (ROOT / task).exists():
        copy_tree(original, args.rev)
        command = ["sby", "-f", task.name]
        log.write(f"$ (in {task.parent}) {shlex.join(command)}\n")
        log.flush()
        code, _ = bounded(command, original / task.parent, args.timeout, log)
        if not args.keep:
            shutil.rmtree(original, ignore_errors=True)
        return code == 0
    if not args.equiv:
        log.write("no equivalence command was given\n")
        return False
    copy_tree(original, args.rev)
    command = args.equiv.format(original=original, mutant=copy, top=pathlib.Path(row["file"]).stem,
                                work=scratch / f"{row['id']}-proof")
    log.write(f"$ {command}\n")
    log.flush()
    code, _ = bounded(shlex.split(command), ROOT, args.timeout, log)
    if not args.keep:
        shutil.rmtree(original, ignore_errors=True)
    return code == 0


def shares_cases(row):
    """A fault in the RTL leaves the generated cases as they are. The case generators read packages, so a
    fault in a package gets cases of its own."""
    return row["file"].startswith("rtl/") and not row["file"].endswith("_pkg.sv")


def run_row(row, args, scratch, baseline_cases):
    start = time.time()
    copy = scratch / row["id"]
    copy_tree(copy, args.rev)
    result = {"id": row["id"], "file": row["file"], "line": row["line"], "test": row["test"], "status": row["status"]}
    with (scratch / f"{row['id']}.log").open("w") as log:
        applied = apply(copy, row)
        if applied is None:
            result.update(outcome="line gone", detail=f"'{row['old']}' is not on one line of the file")
        else:
            moved = "" if applied == int(row["line"]) else f"moved to line {applied}; "
            built, benches = build_check(copy, row["test"], args.elab, log)
            if benches == 0:
                result.update(outcome="no test", detail=f"{moved}no testbench is named {row['test']}")
            elif not built:
                result.update(outcome="build error", detail=f"{moved}see {row['id']}.log")
            else:
                cases = baseline_cases if shares_cases(row) else None
                code, output = run_test(copy, row["test"], args.sim, args.failure_lines, args.seed, args.timeout, log, cases)
                failed = [line.split()[1] for line in output.splitlines() if line.startswith("FAIL ")]
                if code is None:
                    result.update(outcome="timeout", detail=f"{moved}no verdict within {args.timeout} s")
                elif code == 0 and row["status"].startswith("equivalent"):
                    proved = prove(row, args, scratch, copy, log)
                    result.update(outcome="equivalent" if proved else "not proved",
                                  detail=f"{moved}every selected test passed; equivalence {'proved' if proved else 'not proved'}")
                elif code == 0:
                    result.update(outcome="survived", detail=f"{moved}every selected test passed")
                elif failed:
                    result.update(outcome="killed", detail=moved + " ".join(sorted(failed)))
                else:
                    result.update(outcome="no test", detail=f"{moved}the runner failed without a failing test")
    result["seconds"] = f"{time.time() - start:.0f}"
    if not args.keep:
        shutil.rmtree(copy, ignore_errors=True)
    return result


def earlier_baselines(tests, args, scratch):
    """The tests that a test run passed in every run they select, on a tree equal to the one the rows are
    copied from, with the same seed and simulator."""
    if args.tests is None:
        return set()
    copy = scratch / "digest"
    copy_tree(copy, args.rev)
    spec = importlib.util.spec_from_file_location("runner_digest", copy / "dv" / "run_tests.py")
    runner = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(runner)
    header, results = runner.read_results(args.tests)
    expected = runner.run_header(copy, args.sim, args.seed)
    names = runner.collect(argparse.Namespace(sim=args.sim, seed=args.seed, cases=None), copy / "build" / "test")
    shutil.rmtree(copy, ignore_errors=True)
    if header != expected:
        return set()
    reused = set()
    for test in tests:
        selected = {name for name in names if test in name}
        selected |= {name for name, (first, second, _, _) in runner.RATIOS.items() if test in name or {first, second} & selected}
        if selected and all(results.get(name) for name in selected):
            reused.add(test)
    return reused


def baseline(test, args, scratch):
    """The unchanged copy must pass the test first, or no fault can be judged by it. Its generated cases
    are kept for the rows of the same test. A test run on the same tree that passed it stands in for the
    baseline, and its cases are used."""
    if test in args.reused:
        return True, args.tests
    copy = scratch / f"baseline-{test}"
    copy_tree(copy, args.rev)
    cases = scratch / f"cases-{test}"
    shutil.rmtree(cases, ignore_errors=True)
    with (scratch / f"baseline-{test}.log").open("w") as log:
        built, benches = build_check(copy, test, args.elab, log)
        code = None
        if built and benches:
            code, _ = run_test(copy, test, args.sim, args.failure_lines, args.seed, args.timeout, log)
    passed = built and benches > 0 and code == 0
    if passed:
        shutil.move(copy / "build" / "test", cases)
    if not args.keep:
        shutil.rmtree(copy, ignore_errors=True)
    return passed, cases


def test_times(tests, args):
    """Seconds of every run each test selects, from the committed table and the test run's own times."""
    seconds = {}
    for path in [ROOT / "dv" / "test_times.txt"] + ([args.tests / "times.txt"] if args.tests else []):
        if path.exists():
            for line in path.read_text().splitlines():
                name, _, value = line.partition(" ")
                if not line.startswith("#") and value.strip().replace(".", "", 1).isdigit():
                    seconds[name] = float(value)
    return {test: sum(value for name, value in seconds.items() if test in name) for test in tests}


def run_all(rows, args, scratch):
    """Baselines first, then the rows of each passing baseline, on args.jobs workers. A row takes about
    as long as the baseline of its test, so rows of the slowest tests are started first."""
    work = queue.PriorityQueue()
    lock = threading.Lock()
    state = {"open": 0, "order": 0}
    clean, results = {}, {}

    def put(rank, job):
        with lock:
            state["open"] += 1
            state["order"] += 1
            work.put((rank, state["order"], job))

    def finish_baseline(test, passed, cases, seconds):
        clean[test] = cases if passed else None
        source = f"from {os.path.relpath(cases, ROOT)}" if passed and cases == args.tests else f"{seconds:.0f} s"
        print(f"baseline {test}: {'pass' if passed else 'FAIL'} ({source})", flush=True)
        # Rows of the tests that took longest go first
        rank = -times.get(test, seconds)
        for row in rows:
            if row["test"] != test:
                continue
            if passed:
                put((1, rank), ("row", row))
            else:
                results[row["id"]] = {"id": row["id"], "file": row["file"], "line": row["line"], "test": row["test"],
                                      "status": row["status"], "outcome": "baseline fails",
                                      "detail": "the unchanged copy fails this test", "seconds": "0"}

    def worker():
        while True:
            _, _, job = work.get()
            if job is None:
                return
            kind, item = job
            if kind == "baseline":
                start = time.time()
                try:
                    passed, cases = baseline(item, args, scratch)
                except (OSError, subprocess.SubprocessError, ImportError) as error:
                    print(f"baseline {item}: {type(error).__name__}: {error}", flush=True)
                    passed, cases = False, None
                finish_baseline(item, passed, cases, time.time() - start)
            else:
                try:
                    result = run_row(item, args, scratch, clean[item["test"]])
                except (OSError, subprocess.SubprocessError) as error:
                    result = {"id": item["id"], "file": item["file"], "line": item["line"], "test": item["test"],
                              "status": item["status"], "outcome": "runner error",
                              "detail": f"{type(error).__name__}: {error}", "seconds": "0"}
                results[result["id"]] = result
                print(f"{result['id']}  {result['outcome']:12s} {result['test']:12s} {result['detail']}", flush=True)
            with lock:
                state["open"] -= 1
                if state["open"] == 0:
                    for stop in range(len(threads)):
                        work.put(((9, 0), stop, None))

    # Baselines of the tests with the most rows go first
    tests = sorted({row["test"] for row in rows}, key=lambda test: -sum(row["test"] == test for row in rows))
    args.reused = earlier_baselines(tests, args, scratch)
    times = test_times(tests, args)
    for test in tests:
        put((0, 0), ("baseline", test))
    threads = [threading.Thread(target=worker) for _ in range(max(args.jobs, 1))]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    return clean, results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True, help="simulator command template of dv/run_tests.py")
    parser.add_argument("--failure-lines", default=r"FAIL|\bERROR\b", help="failure lines of a log, passed to dv/run_tests.py")
    parser.add_argument("--elab", required=True, help="elaboration command template, with {files} and {top}")
    parser.add_argument("--equiv", default="", help="equivalence command template, with {original}, {mutant}, {top} and {work}")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock limit of one row, in seconds")
    parser.add_argument("--only", default="", help="comma-separated row ids")
    parser.add_argument("--table", default=str(HERE / "mutants.tsv"))
    parser.add_argument("--results", default=str(HERE / "results.tsv"))
    parser.add_argument("--keep", action="store_true", help="keep each row's copy")
    parser.add_argument("--scratch", default=str(ROOT / "build" / "mutants"), help="folder for the copies and logs")
    parser.add_argument("--rev", default="", help="take rtl/ and dv/ from this git revision, not the work tree")
    parser.add_argument("--tests", type=pathlib.Path, help="output folder of a test run whose verdicts and cases stand in "
                        "for the baselines it passed on the same tree")
    args = parser.parse_args()
    if args.tests is not None:
        args.tests = (ROOT / args.tests).resolve()

    # The runner's own time-out would look like a failing test
    if args.timeout >= RUNNER_TIMEOUT_S:
        print(f"FAIL: --timeout must stay under the runner's own {RUNNER_TIMEOUT_S} s")
        return 1

    rows = read_table(pathlib.Path(args.table))
    waived = [row for row in rows if row["status"].startswith("waived")]
    if args.only:
        wanted = set(args.only.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    if not rows:
        print("FAIL: no rows selected")
        return 1
    scratch = pathlib.Path(args.scratch).resolve()
    scratch.mkdir(parents=True, exist_ok=True)
    _, results = run_all(rows, args, scratch)

    # Table of outcomes
    fields = ("id", "file", "line", "test", "outcome", "detail", "seconds", "status")
    ordered = [results[row["id"]] for row in rows]
    lines = ["\t".join(fields)] + ["\t".join(result[field] for field in fields) for result in ordered]
    pathlib.Path(args.results).write_text("\n".join(lines) + "\n")
    print()
    for result in ordered:
        print(f"{result['id']}  {result['file']}:{result['line']:5s} {result['test']:12s} {result['outcome']:12s} "
              f"{result['status'].split()[0]}")

    # Verdict
    counts = {}
    for result in ordered:
        counts[result["outcome"]] = counts.get(result["outcome"], 0) + 1
    excused = [r for r in ordered if r["outcome"] == "equivalent"
               or (r["outcome"] == "survived" and r["status"].startswith("waived") and len(r["status"].split()) > 1)]
    # A survivor listed with its reason in the known-failures list is reported, not failed
    known = set()
    known_path = ROOT / "dv" / "known_failures.txt"
    if known_path.exists():
        for line in known_path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                known.add(line.split()[0])
    listed = [r for r in ordered if r["outcome"] == "survived" and r not in excused and r["id"] in known]
    open_survivors = [r for r in ordered if r["outcome"] == "survived" and r not in excused and r not in listed]
    broken = [r for r in ordered if r["outcome"] in CANNOT_RUN]
    summary = ", ".join(f"{count} {outcome}" for outcome, count in sorted(counts.items()))
    print(f"{len(ordered)} mutants: {summary}; {len(excused)} survivors waived or proved equivalent")
    if len(waived) > WAIVERS_MAX:
        print(f"FAIL: {len(waived)} rows are waived, at most {WAIVERS_MAX} may be")
    for result in listed:
        print(f"known survivor: {result['id']} survived {result['test']}, listed as a known issue")
    for result in open_survivors:
        print(f"FAIL: {result['id']} survived {result['test']}")
    for result in broken:
        print(f"FAIL: {result['id']} could not be judged ({result['outcome']})")
    return 1 if open_survivors or broken or len(waived) > WAIVERS_MAX else 0


if __name__ == "__main__":
    sys.exit(main())
