#!/usr/bin/env python3
"""Mutation check: deliberate one-line RTL faults, each run against the test that must catch it.

  python3 dv/mutants/run_mutants.py            every mutant of dv/mutants/mutants.tsv
  python3 dv/mutants/run_mutants.py M07 M12    the named mutants only

1. Every row is checked (a skipped row, a drawn line never mutated, and a removed row, whose
   statement left the RTL, are not run; each gives its reason): a known status, a proof or
   reason where one is needed, at most two waivers, a named test of some tests.txt, and its old
   text found in its file: on the row's line, else on exactly one line of the file (a row whose
   text is absent, or on several lines none of which is the row's, is stale and fails).
2. Every named test runs unmutated in the working tree (dv/run_tests.py, which reuses the model
   that make test built when the sources are unchanged) and must pass; the mutants on a test that
   does not pass are not counted. It runs beside the mutants.
3. Each mutant is applied to a copy (build/mutants/<id>/: rtl/, dv/, lint/, sw/ and the named
   test's model folder, from a snapshot taken before anything runs), never to the working files,
   and the named test runs there; the copied model recompiles only the generated files that the
   fault changes. Eight at a time, the costliest first (the recorded times of the named test and
   its bench), each compiling two files at a time.
Verdicts: killed (the test fails by its own checks: an assertion, a checker or scoreboard error,
TEST FAILED, the cycle watchdog), survived (it passes), error (the copy does not build, the test
crashes without a check, or the wall-clock time-out: never a kill). The run fails on a stale or
invalid row, a failing unmutated test, an error, and a survivor unless its row is equivalent with
a passing proof (dv/mutants/equiv/<id>.eqy: eqy, gate the mutated file; or <id>.sby: SymbiYosys
miter, gate the mutated file with its module renamed <module>_mut) or waived with its reason.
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
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402  (test list and model folder names)

TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
EQUIV = ROOT / "dv" / "mutants" / "equiv"
OUT = ROOT / "build" / "mutants"
MODELS = OUT / "models"  # snapshot of make test's models, which the unmutated run may rebuild
COLUMNS = ("id", "file", "line", "class", "test", "status", "old", "new", "note")
PARALLEL = 8
MUTANT_TIMEOUT_S = 3600  # wall clock per mutant (build and run); expiry is an error
PROOF_TIMEOUT_S = 900
MAX_WAIVED = 2
CHECK = re.compile(r"%Error|TEST FAILED|assertion|watchdog|\bFAIL")


def read_table(fails):
    rows = []
    for num, line in enumerate(TABLE.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#") or line.startswith("id\t"):
            continue
        fields = line.split("\t")
        if len(fields) != len(COLUMNS) or not fields[2].isdigit():
            sys.exit(f"{TABLE.relative_to(ROOT)}:{num}: unparsed row")
        rows.append(dict(zip(COLUMNS, fields), line=int(fields[2])))
    ids = [r["id"] for r in rows]
    if len(set(ids)) != len(ids):
        sys.exit("duplicate mutant ids")
    if sum(r["status"] == "waived" for r in rows) > MAX_WAIVED:
        fails.append(f"more than {MAX_WAIVED} waived rows")
    fails += [f"{r['id']}: {r['status']} without its reason" for r in rows
              if r["status"] in ("skipped", "removed") and not r["note"].strip()]
    return [r for r in rows if r["status"] not in ("skipped", "removed")]


def locate(row):
    """The row's line in its file (1-based) and None, or None and why the row is stale."""
    path = ROOT / row["file"]
    if not path.is_file():
        return None, f"{row['file']} does not exist"
    text = [t.strip() for t in path.read_text().splitlines()]
    if row["line"] <= len(text) and text[row["line"] - 1] == row["old"]:
        return row["line"], None
    hits = [i + 1 for i, t in enumerate(text) if t == row["old"]]
    if len(hits) == 1:
        return hits[0], None
    if not hits:
        return None, f"the old text is on no line of {row['file']}"
    return None, (f"the old text is not on line {row['line']} but on lines "
                  f"{', '.join(map(str, hits))} of {row['file']}")


def run_tests_in(root, tests, log, env=None, timeout=None):
    """dv/run_tests.py on tests in the tree at root: {test: (verdict, detail)}, verdict pass,
    fail (by a check of the test) or error."""
    proc = subprocess.Popen([sys.executable, "dv/run_tests.py", *tests], cwd=root,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                            start_new_session=True, env=env)
    try:
        out, _ = proc.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        # The session ends the builds and simulations under it too
        os.killpg(proc.pid, signal.SIGKILL)
        proc.communicate()
        return {t: ("error", f"wall-clock time-out after {timeout} s") for t in tests}
    log.parent.mkdir(parents=True, exist_ok=True)
    log.write_text(out)
    verdicts = {}
    for t in tests:
        log = root / "build" / "test" / "logs" / f"{t}.log"
        text = log.read_text(errors="replace") if log.is_file() else ""
        found = [ln.strip()[:160] for ln in text.splitlines() if CHECK.search(ln)]
        if re.search(rf"^PASS {re.escape(t)} ", out, re.M):
            verdicts[t] = ("pass", "")
        elif re.search(rf"^FAIL {re.escape(t)} \(build", out, re.M) or not text:
            verdicts[t] = ("error", "build failed (see build/test/logs)")
        elif "wall-clock time-out" in text:
            verdicts[t] = ("error", "wall-clock time-out of the test")
        elif not found:
            verdicts[t] = ("error", "test failed without a check (crash?)")
        else:
            verdicts[t] = ("fail", found[0])
    return verdicts


def prove(dest, row):
    """The row's equivalence proof on the mutated copy: (passed, summary)."""
    work = dest / "equiv"
    work.mkdir(parents=True, exist_ok=True)
    gate = dest / row["file"]
    eqy, sby = EQUIV / f"{row['id']}.eqy", EQUIV / f"{row['id']}.sby"
    if eqy.is_file():
        tool, tmpl = "eqy", eqy
    elif sby.is_file():
        tool, tmpl = "sby", sby
        src = gate.read_text()
        mod = re.search(r"^module\s+(\w+)", src, re.M).group(1)
        gate = work / f"{mod}_mut.sv"
        gate.write_text(re.sub(rf"^module\s+{mod}\b", f"module {mod}_mut", src, count=1,
                               flags=re.M))
    else:
        return False, f"no proof {eqy.relative_to(ROOT)} or .sby"
    if shutil.which(tool) is None:
        return False, f"missing tool: {tool}"
    cfg = work / tmpl.name
    cfg.write_text(tmpl.read_text().replace("{root}", str(ROOT)).replace("{gate}", str(gate)))
    try:
        res = subprocess.run([tool, "-f", cfg.name], cwd=work, stdout=subprocess.PIPE,
                             stderr=subprocess.STDOUT, text=True, timeout=PROOF_TIMEOUT_S,
                             check=False)
    except subprocess.TimeoutExpired:
        return False, "proof time-out"
    (work / f"{tool}.log").write_text(res.stdout)
    done = re.findall(r"DONE \((\w+)", res.stdout)
    ok = res.returncode == 0 and bool(done) and all(st == "PASS" for st in done)
    return ok, f"{tool} {', '.join(done) or 'no result'}"


def run_mutant(row, key):
    t0 = time.time()
    dest = OUT / row["id"]
    shutil.rmtree(dest, ignore_errors=True)
    for d in ("rtl", "dv", "lint", "sw"):
        shutil.copytree(ROOT / d, dest / d, ignore=shutil.ignore_patterns("__pycache__"))
    # The unmutated model with its file times, so that make rebuilds only what the fault changes
    shutil.copytree(MODELS / key, dest / "build" / "test" / key)
    path = dest / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    old = lines[row["at"] - 1]
    lines[row["at"] - 1] = old[:len(old) - len(old.lstrip())] + row["new"] + "\n"
    path.write_text("".join(lines))
    verdict, detail = run_tests_in(dest, [row["test"]], dest / "run.log",
                                   dict(os.environ, ARP_JOBS="1", ARP_MAKE_JOBS="2"),
                                   MUTANT_TIMEOUT_S)[row["test"]]
    verdict = {"pass": "survived", "fail": "killed"}.get(verdict, verdict)
    if row["status"] == "equivalent":
        ok, why = prove(dest, row)
        detail = f"{detail} [proof: {why}]".strip()
        if not ok and verdict == "survived":
            verdict = "error"
    shutil.rmtree(dest / "build" / "test" / key, ignore_errors=True)
    return verdict, detail, time.time() - t0


def main(argv):
    fails = []
    rows = read_table(fails)
    if argv:
        unknown = set(argv) - {r["id"] for r in rows}
        if unknown:
            sys.exit(f"unknown mutant ids: {' '.join(sorted(unknown))}")
        rows = [r for r in rows if r["id"] in argv]
    keys = {t["name"]: run_tests.build_key(t) for t in run_tests.read_tests()}
    runnable = []
    for r in rows:
        if r["status"] not in ("killed", "equivalent", "waived"):
            fails.append(f"{r['id']}: unknown status '{r['status']}'")
        elif r["status"] != "killed" and not r["note"].strip():
            fails.append(f"{r['id']}: {r['status']} without its proof or reason")
        r["at"], why = locate(r)
        if r["test"] not in keys:
            fails.append(f"{r['id']}: test {r['test']} is in no tests.txt")
        elif why:
            fails.append(f"{r['id']}: stale row: {why}")
        else:
            if r["at"] != r["line"]:
                print(f"note: {r['id']}: the old text is now on line {r['at']} of {r['file']} "
                      f"(row: {r['line']})")
            runnable.append(r)
    t0 = time.time()
    tests = sorted({r["test"] for r in runnable})
    models = sorted({keys[r["test"]] for r in runnable})
    base, env = None, dict(os.environ, ARP_JOBS="2")
    if not all((run_tests.BUILD / k / f"V{k.split('__')[0]}").exists() for k in models):
        base = run_tests_in(ROOT, tests, OUT / "unmutated.log", env)  # builds the models first
    shutil.rmtree(MODELS, ignore_errors=True)
    for key in models:
        shutil.copytree(run_tests.BUILD / key, MODELS / key)
    times = run_tests.read_times()
    runnable.sort(key=lambda r: -(times.get(keys[r["test"]], 300.0) + times.get(r["test"], 60.0)))
    results = {}
    with cf.ThreadPoolExecutor(max_workers=PARALLEL) as pool:
        unmutated = None if base is not None or not tests else \
            pool.submit(run_tests_in, ROOT, tests, OUT / "unmutated.log", env)
        futs = {pool.submit(run_mutant, r, keys[r["test"]]): r for r in runnable}
        for fut in cf.as_completed(futs):
            r = futs[fut]
            verdict, detail, secs = results[r["id"]] = fut.result()
            print(f"{r['id']}: {verdict} ({secs:.0f} s){': ' + detail if detail else ''}",
                  flush=True)
        base = unmutated.result() if unmutated else (base or {})
    for t, (verdict, detail) in sorted(base.items()):
        print(f"unmutated {t}: {verdict}{': ' + detail if detail else ''}", flush=True)
        if verdict != "pass":
            fails.append(f"unmutated test {t} does not pass: the mutants on it are not counted")
    runnable = [r for r in runnable if base[r["test"]][0] == "pass"]
    lines = ["id\tfile\tline\ttest\tstatus\tverdict\tdetail"]
    for r in runnable:
        verdict, detail, _ = results[r["id"]]
        lines.append("\t".join((r["id"], r["file"], str(r["at"]), r["test"], r["status"],
                                verdict, detail)))
        if verdict == "error":
            fails.append(f"{r['id']}: error: {detail}")
        elif verdict == "survived" and r["status"] not in ("equivalent", "waived"):
            fails.append(f"{r['id']}: survived {r['test']} with no recorded proof or waiver")
        elif verdict == "killed" and r["status"] != "killed":
            fails.append(f"{r['id']}: killed but recorded as {r['status']}: update the table")
    OUT.mkdir(parents=True, exist_ok=True)
    (OUT / "results.tsv").write_text("\n".join(lines) + "\n")
    counts = {}
    for verdict, _, _ in results.values():
        counts[verdict] = counts.get(verdict, 0) + 1
    summary = ", ".join(f"{n} {v}" for v, n in sorted(counts.items())) or "none"
    print(f"mutants: {len(runnable)} run ({summary}) in {time.time() - t0:.0f} s; "
          f"results in build/mutants/results.tsv")
    for f in fails:
        print(f"FAIL {f}")
    return 1 if fails or not rows else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
