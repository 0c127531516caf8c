#!/usr/bin/env python3
"""Mutation check: deliberate one-line RTL faults, each run against the test that must catch it.

  python3 dv/mutants/run_mutants.py            every mutant of dv/mutants/mutants.tsv
  python3 dv/mutants/run_mutants.py M07 M12    the named mutants only
  ... --no-schema                              every mutant in a copy of its own

1. Every row is checked (a skipped row, a drawn line never mutated, and a removed row, whose
   statement left the RTL, are not run; each gives its reason): a known status, a proof or
   reason where one is needed, at most two waivers, a named test of some tests.txt, and its old
   text found in its file: on the row's line, else on exactly one line of the file (a row whose
   text is absent, or on several lines none of which is the row's, is stale and fails).
2. Every named test runs unmutated in the working tree (dv/run_tests.py, which reuses the model
   that make test built when the sources are unchanged) and must pass; the mutants on a test that
   does not pass are not counted. It runs beside the mutants. A named test that ran in the make
   test of the same make run (make's ARP_TEST_RUN, recorded by dv/run_tests.py in
   build/test/results.txt) has its verdict from that run and is not run again, so that a make
   run with both goals leaves make test's coverage data alone.
3. Mutant schema: the mutants whose named tests share a bench are built into one copy of the
   sources (build/mutants/schema_<bench>/: rtl/, dv/, lint/, sw/ and the bench's model folder,
   from a snapshot taken before anything runs), never into the working files. Each mutated line
   holds its old and new text, the new selected when the module's selector (set from the
   plusarg +ARP_MUT=<n>, 0 without it) is the row's number. One dv/run_tests.py run there builds
   the bench once, runs every named test with no fault selected (each must pass, else its
   mutants are not counted) and each mutant's test with its plusarg. A row whose line has no
   schema form (a package line, a line in a function, a form no rewrite fits) runs in a copy of
   its own (build/mutants/<id>/) with the line replaced. The copies run in parallel, as many as
   half the CPUs this process may run on (os.sched_getaffinity), at least two.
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
SNAP = OUT / "src"  # snapshot of the sources the copies are made from
COLUMNS = ("id", "file", "line", "class", "test", "status", "old", "new", "note")
CPUS = len(os.sched_getaffinity(0))  # the CPUs this process may run on
MUTANT_TIMEOUT_S = 3600  # wall clock per mutant (build and run); expiry is an error
SCHEMA_TIMEOUT_S = 7200  # wall clock of one schema copy (its build and every test)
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


# ------------------------------------------------------------------------------------------------
# Mutant schema: every mutant of one bench built into one copy, each selected at run time by
# +ARP_MUT=<n> (n: the number of its id); with no plusarg (n = 0) the copy is the design.
# ------------------------------------------------------------------------------------------------
SEL = "arp_mut_sel"
SEL_DECL = (f"  int unsigned {SEL};  // mutant schema: fault selected by +ARP_MUT=<n>, 0 none\n",
            "  initial begin\n",
            f"    if (!$value$plusargs(\"ARP_MUT=%d\", {SEL})) {SEL} = 0;\n",
            "  end\n")


def _close(s, i):
    """Index of the parenthesis closing the one at s[i], or -1."""
    depth = 0
    for j in range(i, len(s)):
        depth += {"(": 1, ")": -1}.get(s[j], 0)
        if depth == 0:
            return j
    return -1


def _depth0(s, chars):
    """Whether any of chars occurs in s outside parentheses, brackets and braces."""
    depth = 0
    for ch in s:
        if ch in "([{":
            depth += 1
        elif ch in ")]}":
            depth -= 1
        elif depth == 0 and ch in chars:
            return True
    return False


def _if_parts(text):
    """(prefix, condition, tail) of a line '[end else ]if (condition)<tail>', else None."""
    m = re.match(r"((?:end\s+)?(?:else\s+)?)if\s*\(", text)
    if not m:
        return None
    j = _close(text, m.end() - 1)
    return None if j < 0 else (m.group(1), text[m.end():j], text[j + 1:])


def _assign_parts(text):
    """(lhs, rhs) of 'assign lhs = rhs' (rhs without its ';'), else None."""
    m = re.match(r"assign\s+([^=]+?)\s*=(?!=)\s*(.*)$", text)
    return (m.group(1), m.group(2)) if m else None


def schema_line(old, new, num):
    """One line that reads as old with no mutant selected and as new with mutant num selected;
    None when the line's form has no such rewrite (the mutant then runs in its own copy)."""
    sel = f"({SEL} == {num})"
    io, inew = _if_parts(old), _if_parts(new)
    if io and inew and io[0] == inew[0] and io[2] == inew[2]:
        return f"{io[0]}if ({sel} ? ({inew[1]}) : ({io[1]})){io[2]}"
    if io and not inew and new == io[0] + io[2].lstrip():
        # A dropped condition: 'end else if (c) begin' -> 'end else begin'
        return f"{io[0]}if ({sel} ? 1'b1 : ({io[1]})){io[2]}"
    ao, an = _assign_parts(old), _assign_parts(new)
    if ao and an and ao[0] == an[0]:
        ro, rn = ao[1], an[1]
        if ro.endswith(";") and rn.endswith(";"):
            return f"assign {ao[0]} = {sel} ? ({rn[:-1]}) : ({ro[:-1]});"
        # A statement continued on the next line after a trailing && or ||: the two operands
        # before it, selected, are the left operand of that operator (no operator of a lower
        # precedence outside parentheses in either)
        for op, lower in (("&&", "|?"), ("||", "?")):
            if ro.endswith(op) and rn.endswith(op):
                ro2, rn2 = ro[:-2].rstrip(), rn[:-2].rstrip()
                if not any(_depth0(x.replace(op, ""), lower) for x in (ro2, rn2)):
                    return f"assign {ao[0]} = ({sel} ? ({rn2}) : ({ro2})) {op}"
        return None
    simple = re.compile(r"(?!(if|else|end|begin|case|unique|assign|return|for)\b)[\w\[\].]")
    if old.endswith(";") and new.endswith(";") and simple.match(old) and simple.match(new) \
            and not any(_depth0(x, ":") for x in (old, new)):
        return f"if {sel} begin {new} end else begin {old} end"
    if old.endswith(";") and new.endswith(";") and re.match(r"(if|for)\s*\(", old) and \
            re.match(r"(if|for)\s*\(", new):
        # a whole one-line if or for statement
        return f"if {sel} begin {new} end else begin {old} end"
    return _group_line(old, new, sel)


def _group_line(old, new, sel):
    """The innermost parenthesized group of old that holds every character in which old and new
    differ, selected between its old and new text (the rest of the line is common to both)."""
    p = 0
    while p < min(len(old), len(new)) and old[p] == new[p]:
        p += 1
    q = 0
    while q < min(len(old), len(new)) - p and old[-1 - q] == new[-1 - q]:
        q += 1
    for i in range(p - 1, -1, -1):
        if old[i] != "(" or (i > 0 and re.match(r"[\w$]", old[i - 1])):
            continue  # not a group, or the argument list of a call
        j = _close(old, i)
        if j < 0 or j < len(old) - q:
            continue
        jn = len(new) - (len(old) - j)
        if jn <= i or _close(new, i) != jn:
            return None
        return f"{old[:i]}({sel} ? {new[i:jn + 1]} : {old[i:j + 1]}){old[j + 1:]}"
    return None


def schema_form(row):
    """Why the row's line cannot take a schema form (None when it can)."""
    path = ROOT / row["file"]
    text = path.read_text()
    if re.search(r"^\s*package\b", text, re.M):
        return "a package (its functions are elaborated constants or shared by every module)"
    if '`include "arp_assert.svh"' not in text:
        return "no assertion include to place the selector after"
    depth = 0
    for line in text.splitlines()[:row["at"] - 1]:
        code = line.split("//", 1)[0]
        depth += len(re.findall(r"\bfunction\b", code)) - len(re.findall(r"\bendfunction\b",
                                                                       code))
    if depth > 0:
        return "inside a function (possibly an elaboration constant)"
    if schema_line(row["old"], row["new"], 1) is None:
        return "no schema form of the line"
    return None


def apply_schema(dest, rows):
    """Writes each row's line in its schema form, and one selector per mutated module."""
    by_file = {}
    for r in rows:
        by_file.setdefault(r["file"], []).append(r)
    for rel, rs in by_file.items():
        path = dest / rel
        lines = path.read_text().splitlines(keepends=True)
        for r in rs:
            old = lines[r["at"] - 1]
            indent = old[:len(old) - len(old.lstrip())]
            lines[r["at"] - 1] = indent + schema_line(r["old"], r["new"], r["num"]) + "\n"
        at = next(i for i, ln in enumerate(lines) if '`include "arp_assert.svh"' in ln)
        lines[at + 1:at + 1] = ["\n", *SEL_DECL]
        path.write_text("".join(lines))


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


def prove(row):
    """The row's equivalence proof on its mutated file (build/mutants/<id>/equiv/): (passed,
    summary). The mutated file is written there alone (a schema copy holds the schema form)."""
    work = OUT / row["id"] / "equiv"
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    lines = (ROOT / row["file"]).read_text().splitlines(keepends=True)
    old = lines[row["at"] - 1]
    lines[row["at"] - 1] = old[:len(old) - len(old.lstrip())] + row["new"] + "\n"
    src = "".join(lines)
    gate = work / pathlib.Path(row["file"]).name
    eqy, sby = EQUIV / f"{row['id']}.eqy", EQUIV / f"{row['id']}.sby"
    if eqy.is_file():
        tool, tmpl = "eqy", eqy
    elif sby.is_file():
        tool, tmpl = "sby", sby
        mod = re.search(r"^module\s+(\w+)", src, re.M).group(1)
        gate = work / f"{mod}_mut.sv"
        src = re.sub(rf"^module\s+{mod}\b", f"module {mod}_mut", src, count=1, flags=re.M)
    else:
        return False, f"no proof {eqy.relative_to(ROOT)} or .sby"
    gate.write_text(src)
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


def recorded_verdicts(run_id):
    """{test: pass or fail} of the dv/run_tests.py run of this make run (ARP_TEST_RUN)."""
    path = run_tests.RESULTS
    if not run_id or not path.is_file():
        return {}
    rows = [line.split("\t") for line in path.read_text().splitlines()]
    return {r[1]: r[2] for r in rows if len(r) == 3 and r[0] == run_id}


def make_copy(dest, key):
    """rtl/, dv/, lint/, sw/ and the unmutated model of bench key (with its file times, so that
    make rebuilds only what the faults change) in dest."""
    shutil.rmtree(dest, ignore_errors=True)
    for d in ("rtl", "dv", "lint", "sw"):
        shutil.copytree(SNAP / d, dest / d, ignore=shutil.ignore_patterns("__pycache__"))
    shutil.copytree(MODELS / key, dest / "build" / "test" / key)


def finish(row, verdict, detail):
    verdict = {"pass": "survived", "fail": "killed"}.get(verdict, verdict)
    if row["status"] == "equivalent":
        ok, why = prove(row)
        detail = f"{detail} [proof: {why}]".strip()
        if not ok and verdict == "survived":
            verdict = "error"
    return verdict, detail


def run_mutant(row, key):
    """One mutant in its own copy (build/mutants/<id>/)."""
    t0 = time.time()
    dest = OUT / row["id"]
    make_copy(dest, key)
    path = dest / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    old = lines[row["at"] - 1]
    lines[row["at"] - 1] = old[:len(old) - len(old.lstrip())] + row["new"] + "\n"
    path.write_text("".join(lines))
    verdict, detail = run_tests_in(dest, [row["test"]], dest / "run.log",
                                   dict(os.environ, ARP_JOBS="1", ARP_MAKE_JOBS="2"),
                                   MUTANT_TIMEOUT_S)[row["test"]]
    shutil.rmtree(dest / "build" / "test" / key, ignore_errors=True)
    return {row["id"]: (*finish(row, verdict, detail), time.time() - t0, "copy")}, {}


def run_schema(rows, key, tests):
    """Every mutant of bench key in one copy (build/mutants/schema_<bench>/): the named tests
    with no fault selected, then each mutant's test with +ARP_MUT=<n>, in one dv/run_tests.py
    run. The unselected runs must pass; a copy that does not build is an error of each row."""
    t0 = time.time()
    dest = OUT / f"schema_{key}"
    make_copy(dest, key)
    apply_schema(dest, rows)
    spec = {t["name"]: t for t in run_tests.read_tests()}
    lst = ["# Mutant schema: each mutant's named test with its fault selected (generated by "
           "dv/mutants/run_mutants.py in this copy only)"]
    for r in rows:
        t = spec[r["test"]]
        lst.append(" ".join((f"{r['test']}__{r['id']}", t["top"], t["flist"], *t["args"],
                             f"+ARP_MUT={r['num']}")))
    (dest / "dv" / "mutants" / "schema").mkdir(parents=True, exist_ok=True)
    (dest / "dv" / "mutants" / "schema" / "tests.txt").write_text("\n".join(lst) + "\n")
    names = sorted(tests) + [f"{r['test']}__{r['id']}" for r in rows]
    jobs = str(max(1, CPUS // 2))
    res = run_tests_in(dest, names, dest / "run.log",
                       dict(os.environ, ARP_JOBS=jobs, ARP_MAKE_JOBS=str(CPUS)),
                       SCHEMA_TIMEOUT_S)
    secs = time.time() - t0
    out = {}
    for r in rows:
        verdict, detail = res[f"{r['test']}__{r['id']}"]
        out[r["id"]] = (*finish(r, verdict, detail), secs, "schema")
    shutil.rmtree(dest / "build" / "test" / key, ignore_errors=True)
    return out, {t: res[t] for t in tests}


def main(argv):
    fails = []
    rows = read_table(fails)
    no_schema = "--no-schema" in argv
    argv = [a for a in argv if a != "--no-schema"]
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
        r["num"] = int(re.sub(r"\D", "", r["id"]) or 0)
        if r["test"] not in keys:
            fails.append(f"{r['id']}: test {r['test']} is in no tests.txt")
        elif why:
            fails.append(f"{r['id']}: stale row: {why}")
        elif r["num"] == 0 or sum(x.get("num") == r["num"] for x in runnable):
            fails.append(f"{r['id']}: the id gives no schema number of its own")
        else:
            if r["at"] != r["line"]:
                print(f"note: {r['id']}: the old text is now on line {r['at']} of {r['file']} "
                      f"(row: {r['line']})")
            runnable.append(r)
    t0 = time.time()
    tests = sorted({r["test"] for r in runnable})
    models = sorted({keys[r["test"]] for r in runnable})
    base, env = None, dict(os.environ, ARP_JOBS=str(max(1, CPUS // 4)))
    # The named tests that ran in this make run's make test (the same tree and models) keep
    # that run's verdict and are not run again; every other named test runs here
    recorded = recorded_verdicts(os.environ.get("ARP_TEST_RUN"))
    done = {t: (recorded[t], "in this make run's make test") for t in tests if t in recorded}
    tests_here = [t for t in tests if t not in recorded]
    if done:
        print(f"{len(done)} of {len(tests)} named tests ran unmutated in this make run's make test")
    if not all((run_tests.BUILD / k / f"V{k.split('__')[0]}").exists() for k in models):
        base = run_tests_in(ROOT, tests, OUT / "unmutated.log", env)  # builds the models first
    # Snapshot of the sources and models before anything runs (the unmutated run may rebuild)
    shutil.rmtree(SNAP, ignore_errors=True)
    for d in ("rtl", "dv", "lint", "sw"):
        shutil.copytree(ROOT / d, SNAP / d, ignore=shutil.ignore_patterns("__pycache__"))
    shutil.rmtree(MODELS, ignore_errors=True)
    for key in models:
        shutil.copytree(run_tests.BUILD / key, MODELS / key)
    # Schema groups (one copy per bench) and the mutants whose line has no schema form
    groups, single = {}, []
    for r in runnable:
        why = "schema off (--no-schema)" if no_schema else schema_form(r)
        if why:
            print(f"note: {r['id']}: in its own copy: {why}")
            single.append(r)
        else:
            groups.setdefault(keys[r["test"]], []).append(r)
    times = run_tests.read_times()
    cost = {k: times.get(k, 300.0) + sum(times.get(r["test"], 60.0) for r in rs)
            for k, rs in groups.items()}
    single.sort(key=lambda r: -(times.get(keys[r["test"]], 300.0) + times.get(r["test"], 60.0)))
    results, schema_base = {}, {}
    with cf.ThreadPoolExecutor(max_workers=max(2, CPUS // 2)) as pool:
        unmutated = None if base is not None or not tests_here else \
            pool.submit(run_tests_in, ROOT, tests_here, OUT / "unmutated.log", env)
        futs = [pool.submit(run_schema, rs, k, sorted({r["test"] for r in rs}))
                for k, rs in sorted(groups.items(), key=lambda kv: -cost[kv[0]])]
        futs += [pool.submit(run_mutant, r, keys[r["test"]]) for r in single]
        for fut in cf.as_completed(futs):
            res, sbase = fut.result()
            schema_base.update(sbase)
            for mid, (verdict, detail, secs, how) in sorted(res.items()):
                results[mid] = (verdict, detail, secs)
                print(f"{mid}: {verdict} ({how}, {secs:.0f} s){': ' + detail if detail else ''}",
                      flush=True)
        base = unmutated.result() if unmutated else (base or {})
        base = {**done, **base}
    for t, (verdict, detail) in sorted(base.items()):
        print(f"unmutated {t}: {verdict}{': ' + detail if detail else ''}", flush=True)
        if verdict != "pass":
            fails.append(f"unmutated test {t} does not pass: the mutants on it are not counted")
    for t, (verdict, detail) in sorted(schema_base.items()):
        print(f"schema copy, no fault selected, {t}: {verdict}{': ' + detail if detail else ''}",
              flush=True)
        if verdict != "pass":
            fails.append(f"test {t} does not pass in the schema copy with no fault selected: "
                         "the mutants on it are not counted")
    runnable = [r for r in runnable if base[r["test"]][0] == "pass" and
                schema_base.get(r["test"], ("pass",))[0] == "pass"]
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
    for r in runnable:
        verdict = results[r["id"]][0]
        counts[verdict] = counts.get(verdict, 0) + 1
    summary = ", ".join(f"{n} {v}" for v, n in sorted(counts.items())) or "none"
    print(f"mutants: {len(runnable)} run ({summary}) in {time.time() - t0:.0f} s on {CPUS} CPUs; "
          f"results in build/mutants/results.tsv")
    for f in fails:
        print(f"FAIL {f}")
    return 1 if fails or not rows else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
