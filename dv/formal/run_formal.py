#!/usr/bin/env python3
"""Run every SymbiYosys proof in dv/formal (*.sby), each task (prove, cover) in its own folder
build/formal/<proof>_<task>, in parallel, and print one line per proof.

A proof passes only when every task of its .sby ends with status PASS: a failed assertion, an
unreached cover, an undecided proof (UNKNOWN), an error, a time-out or a missing tool is a
failure. A task listed in dv/formal/known_failures.txt (<proof>_<task> and its reason) that does
not pass is reported KNOWN-FAIL and does not fail the run; a listed task that passes is noted.
Exit status 1 when any proof has a task that does not pass and is not listed.
Usage: run_formal.py [proof names...]   (default: every .sby)
A task that dv/run_tests.py ran in its pool in the same make run (make's ARP_FORMAL_RUN, the
same in both, recorded with each result in build/formal/results.txt) is reported from its
result; every other task is run here.
"""
import concurrent.futures as cf
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
FV = ROOT / "dv" / "formal"
BUILD = ROOT / "build" / "formal"
RESULTS = BUILD / "results.txt"
TASK_TIMEOUT_S = 900
JOBS = max(1, min(4, len(os.sched_getaffinity(0))))  # proofs at once: the CPUs it may use


def tasks_of(sby):
    """Task names of the [tasks] section (a .sby without one is one unnamed task)."""
    tasks, in_tasks = [], False
    for line in sby.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line.startswith("["):
            in_tasks = line == "[tasks]"
            continue
        if in_tasks and line:
            tasks.append(line.split()[0])
    return tasks or [""]


def proof_tasks(only=()):
    return [(p.stem, p, t) for p in sorted(FV.glob("*.sby")) if not only or p.stem in only
            for t in tasks_of(p)]


def save(run_id, results):
    """Results of run_task, for the make formal of the same make run."""
    BUILD.mkdir(parents=True, exist_ok=True)
    RESULTS.write_text("".join(f"{run_id}\t{p}\t{t}\t{st}\t{secs:.0f}\t{d.replace(chr(9), ' ')}\n"
                               for p, t, st, secs, d in results))


def load(run_id):
    if not run_id or not RESULTS.is_file():
        return {}
    rows = [line.split("\t") for line in RESULTS.read_text().splitlines()]
    return {(r[1], r[2]): (r[1], r[2], r[3], float(r[4]), r[5]) for r in rows
            if len(r) == 6 and r[0] == run_id}


def run_task(proof, sby, task):
    workdir = BUILD / (f"{proof}_{task}" if task else proof)
    if workdir.exists():
        shutil.rmtree(workdir)
    cmd = ["sby", "-f", "-d", str(workdir), sby.name] + ([task] if task else [])
    t0 = time.time()
    # Each task runs in its own process group, so that a time-out also stops the solvers it
    # started (sby's children), not only sby.
    proc = subprocess.Popen(cmd, cwd=FV, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True, start_new_session=True)
    try:
        out, _ = proc.communicate(timeout=TASK_TIMEOUT_S)
        status_file = workdir / "status"
        status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
        if proc.returncode != 0 and status == "PASS":
            status = "ERROR"
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGTERM)
        try:
            out, _ = proc.communicate(timeout=30)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            out, _ = proc.communicate()
        status = "TIMEOUT"
    BUILD.mkdir(parents=True, exist_ok=True)
    log = BUILD / (f"{proof}_{task}.log" if task else f"{proof}.log")
    log.write_text(" ".join(cmd) + "\n" + out)
    detail = ""
    if status != "PASS":
        found = re.findall(r"(failed assertion \S+|unreached cover statement[^\n]*|ERROR.*)", out,
                           re.IGNORECASE)
        detail = found[0] if found else f"see {log.relative_to(ROOT)}"
    return proof, task, status, time.time() - t0, detail


def main():
    if shutil.which("sby") is None or shutil.which("yosys") is None:
        print("missing tool: sby or yosys")
        return 1
    todo = proof_tasks(set(sys.argv[1:]))
    if not todo:
        print("no proofs found")
        return 1
    recorded = load(os.environ.get("ARP_FORMAL_RUN"))
    known = set()
    known_path = FV / "known_failures.txt"
    if known_path.exists():
        for line in known_path.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                known.add(line.split()[0])
    BUILD.mkdir(parents=True, exist_ok=True)
    results = {}
    runs = [recorded[(p, t)] for p, _, t in todo if (p, t) in recorded]
    if runs:
        print(f"{len(runs)} of {len(todo)} proof tasks ran in this make run's make test")
    with cf.ThreadPoolExecutor(max_workers=JOBS) as pool:
        futs = [pool.submit(run_task, *a) for a in todo if (a[0], a[2]) not in recorded]
        runs += [fut.result() for fut in cf.as_completed(futs)]
    for proof, task, status, secs, detail in runs:
        results.setdefault(proof, []).append((task, status, secs, detail))
    failed = 0
    notes = []
    for proof in sorted(results):
        runs = sorted(results[proof])
        bad = [task for task, status, _, _ in runs if status != "PASS"]
        unlisted = [task for task in bad if f"{proof}_{task}" not in known]
        notes += [f"note: {proof}_{task} is listed as a known failure but passed"
                  for task, status, _, _ in runs
                  if status == "PASS" and f"{proof}_{task}" in known]
        tag = "PASS" if not bad else ("FAIL" if unlisted else "KNOWN-FAIL")
        failed += 1 if unlisted else 0
        parts = []
        for task, status, secs, detail in runs:
            note = f": {detail}" if detail else ""
            parts.append(f"{task or 'run'} {status} {secs:.0f} s{note}")
        print(f"{tag} {proof} ({'; '.join(parts)})", flush=True)
    for note in notes:
        print(note)
    print(f"{len(results) - failed} proofs passed or known failures, {failed} failed")
    return 1 if failed else 0

if __name__ == "__main__":
    sys.exit(main())
