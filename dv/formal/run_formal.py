#!/usr/bin/env python3
"""Run every SymbiYosys proof in dv/formal (*.sby), each task (prove, cover) in its own folder
build/formal/<proof>_<task>, in parallel, and print one line per proof.

A proof passes only when every task of its .sby ends with status PASS: a failed assertion, an
unreached cover, an undecided proof (UNKNOWN), an error, a time-out or a missing tool is a
failure. Exit status 1 when any proof does not pass.
Usage: run_formal.py [proof names...]   (default: every .sby)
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
TASK_TIMEOUT_S = 300
JOBS = 4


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
    only = set(sys.argv[1:])
    proofs = [p for p in sorted(FV.glob("*.sby")) if not only or p.stem in only]
    if not proofs:
        print("no proofs found")
        return 1
    BUILD.mkdir(parents=True, exist_ok=True)
    results = {}
    with cf.ThreadPoolExecutor(max_workers=JOBS) as pool:
        futs = [pool.submit(run_task, p.stem, p, t) for p in proofs for t in tasks_of(p)]
        for fut in cf.as_completed(futs):
            proof, task, status, secs, detail = fut.result()
            results.setdefault(proof, []).append((task, status, secs, detail))
    failed = 0
    for proof in sorted(results):
        runs = sorted(results[proof])
        ok = all(status == "PASS" for _, status, _, _ in runs)
        failed += 0 if ok else 1
        parts = []
        for task, status, secs, detail in runs:
            note = f": {detail}" if detail else ""
            parts.append(f"{task or 'run'} {status} {secs:.0f} s{note}")
        print(f"{'PASS' if ok else 'FAIL'} {proof} ({'; '.join(parts)})", flush=True)
    print(f"{len(results) - failed} proofs passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
