#!/usr/bin/env python3
"""Runs every SymbiYosys task under dv/formal and prints one line per task."""

import argparse
import concurrent.futures
import os
import pathlib
import signal
import subprocess
import sys
import time

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parent.parent
TIMEOUT_S = 900
# The eviction cover needs three dispatches in its trace, and its solver takes
# about 1,000 s on a loaded machine, so it gets twice the common limit.
TASK_TIMEOUT_S = {"sched_cover_eviction": 1800}
TIMES = "times.txt"


def read_sby(path):
    """Task names and, per task, the mode, depth and engine of a .sby file."""
    sections = {}
    section = None
    for line in path.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        if line.startswith("[") and line.endswith("]"):
            section = line[1:-1].strip()
            sections.setdefault(section, [])
        elif section is not None:
            sections[section].append(line)
    # A task line names the task and then its tags, and a line prefixed with a tag holds for every task that has it
    tags = {}
    for line in sections.get("tasks", []):
        words = line.split()
        tags[words[0]] = set(words)
    tasks = list(tags) or [""]
    names = set().union(*tags.values()) if tags else set()

    def lines_for(name, task):
        picked = []
        for line in sections.get(name, []):
            head, colon, rest = line.partition(":")
            if colon and " " not in head.strip() and head.strip() in names:
                if head.strip() in tags.get(task, ()):
                    picked.append(rest.strip())
            else:
                picked.append(line)
        return picked

    settings = {}
    for task in tasks:
        options = {}
        for line in lines_for("options", task):
            key, _, value = line.partition(" ")
            options[key] = value.strip()
        engines = lines_for("engines", task)
        settings[task] = {
            "mode": options.get("mode", "?"),
            "depth": options.get("depth", "20"),
            "engine": engines[0] if engines else "?",
        }
    return settings


def task_timeout(sby, task, default):
    """The common limit, or the longer one of a task that needs it."""
    name = sby.stem + (f"_{task}" if task else "")
    return max(default, TASK_TIMEOUT_S.get(name, 0))


def describe(setting):
    """What a passing task shows, with its depth."""
    mode = setting["mode"]
    depth = setting["depth"]
    if mode == "prove":
        if setting["engine"].startswith("abc pdr"):
            return "unbounded (PDR)"
        return f"unbounded (k-induction, depth {depth})"
    if mode == "bmc":
        return f"bounded, depth {depth}"
    if mode == "cover":
        return f"covers reached within depth {depth}"
    return f"mode {mode}, depth {depth}"


def run_task(sby, task, out, timeout):
    """One sby task in its own folder; returns the status word and seconds taken."""
    name = sby.stem + (f"_{task}" if task else "")
    work = out / name
    command = ["sby", "-f", "-d", str(work), sby.name] + ([task] if task else [])
    start = time.monotonic()
    try:
        process = subprocess.Popen(command, cwd=sby.parent, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                                   start_new_session=True)
    except FileNotFoundError:
        return name, "NO-SBY", time.monotonic() - start
    try:
        output, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        # sby stops its engines itself on SIGTERM, which a kill of its group would leave behind
        process.terminate()
        try:
            process.communicate(timeout=60)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.communicate()
        return name, "TIMEOUT", time.monotonic() - start
    seconds = time.monotonic() - start
    status = "ERROR"
    for line in output.splitlines():
        if "DONE (" in line:
            status = line.split("DONE (", 1)[1].split(",", 1)[0]
    if process.returncode != 0 and status == "PASS":
        status = "ERROR"
    return name, status, seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=str(ROOT / "build" / "formal"), help="folder for the task folders")
    parser.add_argument("--jobs", type=int, default=1, help="tasks run at once")
    parser.add_argument("--timeout", type=int, default=TIMEOUT_S, help="seconds a task may take before it counts as failed")
    parser.add_argument("--only", default="", help="run only the tasks whose name holds this text")
    args = parser.parse_args()

    out = pathlib.Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    files = sorted(HERE.glob("*/*.sby"))
    if not files:
        print("FAIL: no .sby file found")
        return 1

    work = []
    for sby in files:
        for task, setting in read_sby(sby).items():
            if args.only in sby.stem + (f"_{task}" if task else ""):
                work.append((sby, task, setting))
    if not work:
        print(f"FAIL: no formal task matches {args.only!r}")
        return 1

    # Each task takes one core. The longest start first: by the times of the last
    # run in this folder where there are any, and by depth where there are none.
    times = {}
    for line in (out / TIMES).read_text().splitlines() if (out / TIMES).exists() else []:
        name, _, seconds = line.partition(" ")
        try:
            times[name] = float(seconds)
        except ValueError:
            continue

    def rank(item):
        sby, task, setting = item
        name = sby.stem + (f"_{task}" if task else "")
        depth = int(setting["depth"]) if setting["depth"].isdigit() else 0
        return (name not in times, -times.get(name, 0.0), -depth)

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(args.jobs, 1)) as pool:
        futures = {pool.submit(run_task, sby, task, out, task_timeout(sby, task, args.timeout)): index
                   for index, (sby, task, _) in sorted(
            enumerate(work), key=lambda pair: rank(pair[1]))}
        results = [None] * len(work)
        for future in concurrent.futures.as_completed(futures):
            results[futures[future]] = future.result()
    for name, status, seconds in results:
        if status == "PASS":
            times[name] = seconds
    (out / TIMES).write_text("".join(f"{name} {seconds:.0f}\n" for name, seconds in sorted(times.items())))

    # A task listed with its reason in the known-failures list is reported, not failed
    known = set()
    known_path = ROOT / "dv" / "known_failures.txt"
    if known_path.exists():
        for line in known_path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                known.add(line.split()[0])

    failed = 0
    listed = 0
    for (sby, _, setting), (name, status, seconds) in zip(work, results):
        where = sby.relative_to(HERE)
        verdict = "PASS" if status == "PASS" else "FAIL"
        if verdict != "PASS" and f"formal-{name}" in known:
            verdict = "KNOWN"
            listed += 1
        elif verdict != "PASS":
            failed += 1
        print(f"{verdict:5}  {name:16} {describe(setting):40} {status:8} {seconds:6.0f} s  {where}")
    print(f"{len(work) - failed - listed} of {len(work)} formal tasks passed, {listed} known failures")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
