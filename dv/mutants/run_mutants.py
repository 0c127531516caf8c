#!/usr/bin/env python3
"""Mutation check: deliberate one-line RTL faults, each run against the test that must catch it.

The table (dv/mutants/mutants.tsv) lists every drawn line: the mutants with their old and new
line text and the test that must fail on them, and the drawn lines that were skipped. A mutant is
applied to a copy of the repository's rtl/, dv/, lint/ and sw/ in build/mutants/<id>/, never to
the working files, and the named test runs there with dv/run_tests.py (which builds into the
copy's build/).

  python3 dv/mutants/run_mutants.py              run every mutant of the table (4 at a time)
  python3 dv/mutants/run_mutants.py M07 M12      run the named mutants only
  python3 dv/mutants/run_mutants.py --all-tests  also run every other test of the named test's
                                                 bench on each mutant and list those that fail
  python3 dv/mutants/run_mutants.py --candidates list the candidate lines (file:line:text)
  python3 dv/mutants/run_mutants.py --draw N     write build/mutants/candidates.txt, the random
                                                 source and the first N lines of the draw

Verdicts: killed (the test fails by its own checks: an assertion, a scoreboard or checker error,
TEST FAILED, the cycle watchdog), survived (the test passes), error (the copy does not build, the
test crashes without a check, or the wall-clock time-out: never a kill). Before the mutants, every
named test runs once unmutated in build/mutants/base/ and must pass. The run fails on a stale
table line (old text not on that line), an error, a failing unmutated test, and on a survivor
unless its row records an equivalence proof or a waiver (at most two waivers). A row marked
equivalent names its proof, which must pass as well: dv/mutants/equiv/<id>.eqy (eqy against the
mutated file) or dv/mutants/equiv/<id>.sby (a SymbiYosys miter of the unit against its mutated
copy, module renamed <module>_mut, from reset).
"""
import concurrent.futures as cf
import hashlib
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
OUT = ROOT / "build" / "mutants"
COPY_DIRS = ("rtl", "dv", "lint", "sw")
PARALLEL = 4
MUTANT_TIMEOUT_S = 3600  # wall clock per mutant (build and run); expiry is an error
MAX_WAIVED = 2
COLUMNS = ("id", "file", "line", "class", "test", "status", "old", "new", "note")

# ------------------------------------------------------------------------------------------------
# Candidate lines: RTL statement lines under rtl/. Left out: comments and blank lines,
# declarations (types, parameters, localparams, signals), module port lists, instance port
# connections, typedef bodies, assertion macros, preprocessor lines, elaboration checks, lint
# sinks (assign unused_*), process headers (always_ff/always_comb/function) and lines of block
# structure only (begin, end, else, endcase, case labels that only open a block).
# ------------------------------------------------------------------------------------------------
TYPE_WORDS = {"logic", "wire", "reg", "bit", "int", "integer", "localparam", "parameter",
              "typedef", "genvar", "input", "output", "inout", "import", "export", "struct"}
KEYWORDS = {"assign", "if", "else", "case", "unique", "priority", "for", "return", "default",
            "unique0", "casez", "casex", "begin", "end"}
STRUCT_ONLY = re.compile(r"^(end|begin|else|endcase|endgenerate|generate|endfunction|endmodule|"
                         r"endpackage|default\s*:\s*begin|else\s+begin|end\s+else(\s+begin)?|"
                         r"[\w\s]*:\s*begin|\{|\}\)|end\s*:\s*\w+|\);?|\}\s*\w*;?|join|"
                         r"endtask)(\s*:\s*\w+)?$")
PROCESS_WORDS = ("always_ff", "always_comb", "always_latch", "function", "task", "initial",
                 "final")
SYSTEM_TASKS = ("$error", "$fatal", "$info", "$warning", "$display")


def strip_comment(s, in_block):
    out = ""
    i = 0
    while i < len(s):
        if in_block:
            j = s.find("*/", i)
            if j < 0:
                return out, True
            i = j + 2
            in_block = False
        elif s.startswith("//", i):
            break
        elif s.startswith("/*", i):
            in_block = True
            i += 2
        elif s[i] == '"':
            j = s.find('"', i + 1)
            j = len(s) - 1 if j < 0 else j
            out += s[i:j + 1]
            i = j + 1
        else:
            out += s[i]
            i += 1
    return out, in_block


def is_declaration(code, word):
    if word in TYPE_WORDS:
        return True
    # <type>_t / <type>_e name ...; (an assignment to a signal named *_t is not one)
    return bool(re.match(r"\w+_[te]\b", word) and
                re.match(r"\w+\s*(\[[^\]]*\]\s*)*\w+\s*(\[[^\]]*\]\s*)*[;,=]", code) and
                not re.match(r"\w+\s*(\[[^\]]*\]\s*)*<?=", code))


def file_candidates(path):
    in_block = False
    skip = None
    depth = 0
    res = []
    for num, raw in enumerate(path.read_text().splitlines(), 1):
        code, in_block = strip_comment(raw, in_block)
        code = code.strip()
        if not code:
            continue
        opens = code.count("(") + code.count("{")
        closes = code.count(")") + code.count("}")
        if skip:
            depth += opens - closes
            if skip == "hdr":
                if depth <= 0 and code.endswith(");"):
                    skip = None
            elif skip == "macro":
                if depth <= 0:
                    skip = None
            elif depth <= 0 and code.endswith(";"):
                skip = None
            continue
        first = re.match(r"[`$]?\w+", code)
        word = first.group(0) if first else ""
        depth = opens - closes
        if code.startswith("`"):
            if word.startswith("`ARP_") and depth > 0:
                skip = "macro"
            continue
        if word in ("module", "interface"):
            skip = None if code.endswith(");") else "hdr"
            continue
        if word == "package":
            continue
        if is_declaration(code, word):
            if not code.endswith(";"):
                skip = "decl"
            continue
        if (re.match(r"\w+\s*#\s*\(", code) or re.match(r"\w+\s+\w+\s*\(", code)
                or re.match(r"arp_\w+$", code)) and word not in KEYWORDS:
            if re.match(r"arp_\w+$", code) or depth > 0 or not code.endswith(";"):
                skip = "inst"
            continue
        if re.match(r"assign\s+unused", code) or word in SYSTEM_TASKS:
            if not code.endswith(";"):
                skip = "sink"
            continue
        if re.search(r"begin\s*:\s*g_(chk|err)", code):
            continue
        if word in PROCESS_WORDS or STRUCT_ONLY.match(code):
            continue
        res.append((num, raw))
    return res


def candidates(root=ROOT):
    lines = []
    for path in sorted((root / "rtl").rglob("*.sv")):
        rel = path.relative_to(root)
        for num, raw in file_candidates(path):
            lines.append(f"{rel}:{num}:{raw.strip()}")
    return lines


def random_source(path, size=1 << 17):
    """A fixed pseudo-random byte stream for shuf: SHA-256 of 'arroyo-pmu mutants <i>'."""
    with open(path, "wb") as out:
        i = 0
        while i * 32 < size:
            out.write(hashlib.sha256(f"arroyo-pmu mutants {i}".encode()).digest())
            i += 1


def draw(count):
    OUT.mkdir(parents=True, exist_ok=True)
    cand = OUT / "candidates.txt"
    rnd = OUT / "draw.rnd"
    cand.write_text("\n".join(candidates()) + "\n")
    random_source(rnd)
    cmd = ["shuf", "-n", str(count), f"--random-source={rnd}", str(cand)]
    res = subprocess.run(cmd, stdout=subprocess.PIPE, text=True, check=True)
    print(f"# {sum(1 for _ in cand.open())} candidate lines; "
          f"shuf -n {count} --random-source=build/mutants/draw.rnd build/mutants/candidates.txt")
    sys.stdout.write(res.stdout)


# ------------------------------------------------------------------------------------------------
# Table
# ------------------------------------------------------------------------------------------------
def read_table():
    rows = []
    for num, line in enumerate(TABLE.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields[0] == "id":
            continue
        if len(fields) != len(COLUMNS):
            sys.exit(f"{TABLE.relative_to(ROOT)}:{num}: {len(fields)} fields, "
                     f"{len(COLUMNS)} expected")
        row = dict(zip(COLUMNS, fields))
        row["line"] = int(row["line"])
        row["src"] = num
        rows.append(row)
    ids = [r["id"] for r in rows]
    dups = sorted({i for i in ids if ids.count(i) > 1})
    if dups:
        sys.exit(f"duplicate mutant ids: {' '.join(dups)}")
    return rows


def stale(row):
    """None when the old text is the (trimmed) text of that line, else the reason."""
    path = ROOT / row["file"]
    if not path.exists():
        return f"{row['file']} does not exist"
    lines = path.read_text().splitlines()
    if row["line"] > len(lines) or lines[row["line"] - 1].strip() != row["old"]:
        hits = [i + 1 for i, t in enumerate(lines) if t.strip() == row["old"]]
        where = f" (the text is now on line {', '.join(map(str, hits))})" if hits else ""
        return f"{row['file']}:{row['line']} no longer reads the old text{where}"
    return None


def make_copy(dest):
    if dest.exists():
        shutil.rmtree(dest)
    dest.mkdir(parents=True)
    for d in COPY_DIRS:
        shutil.copytree(ROOT / d, dest / d, ignore=shutil.ignore_patterns("__pycache__"))


def apply_mutant(dest, row):
    path = dest / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    old = lines[row["line"] - 1]
    indent = old[:len(old) - len(old.lstrip())]
    lines[row["line"] - 1] = indent + row["new"] + "\n"
    path.write_text("".join(lines))


def first_check(text):
    for line in text.splitlines():
        if re.search(r"%Error|TEST FAILED|assertion|watchdog|\bFAIL", line):
            return line.strip()[:160]
    return ""


def run_in_copy(dest, tests):
    """Run tests with dv/run_tests.py in a copy; returns {test: (verdict, detail)}."""
    t0 = time.time()
    # A session of its own, so that a time-out ends the builds and simulations under it too
    proc = subprocess.Popen([sys.executable, "dv/run_tests.py", *tests], cwd=dest,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                            start_new_session=True)
    try:
        out, _ = proc.communicate(timeout=MUTANT_TIMEOUT_S)
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        proc.communicate()
        return {t: ("error", f"wall-clock time-out after {MUTANT_TIMEOUT_S} s") for t in tests}, \
            time.time() - t0
    (dest / "run.log").write_text(out)
    verdicts = {}
    for t in tests:
        log = dest / "build" / "test" / "logs" / f"{t}.log"
        if re.search(rf"^PASS {re.escape(t)} ", out, re.M):
            verdicts[t] = ("pass", "")
        elif re.search(rf"^FAIL {re.escape(t)} \(build", out, re.M) or not log.exists():
            verdicts[t] = ("error", "build failed (see run.log and build/test/logs)")
        else:
            text = log.read_text(errors="replace")
            if "wall-clock time-out" in text:
                verdicts[t] = ("error", "wall-clock time-out")
            elif not first_check(text):
                verdicts[t] = ("error", "test failed without a check (crash?)")
            else:
                verdicts[t] = ("fail", first_check(text))
    # The model directories are large; the logs stay
    for key in (dest / "build" / "test").glob("*__*"):
        shutil.rmtree(key, ignore_errors=True)
    return verdicts, time.time() - t0


def run_baseline(tests):
    dest = OUT / "base"
    make_copy(dest)
    return run_in_copy(dest, sorted(tests))


def read_tests():
    """{test: (tb top, file list)} of every dv/**/tests.txt line."""
    tests = {}
    for path in sorted(ROOT.glob("dv/**/tests.txt")):
        for line in path.read_text().splitlines():
            fields = line.split("#", 1)[0].split()
            if len(fields) >= 3:
                tests[fields[0]] = (fields[1], fields[2])
    return tests


def prove_equivalent(dest, row):
    """Run the row's equivalence proof on the mutated copy: dv/mutants/equiv/<id>.eqy (eqy, the
    gate is the mutated file) or dv/mutants/equiv/<id>.sby (SymbiYosys miter, the gate is the
    mutated file with its module renamed <module>_mut)."""
    equiv = ROOT / "dv" / "mutants" / "equiv"
    if (equiv / f"{row['id']}.eqy").exists():
        return prove_eqy(dest, row, equiv / f"{row['id']}.eqy")
    tmpl = equiv / f"{row['id']}.sby"
    if not tmpl.exists():
        return False, f"no proof {tmpl.relative_to(ROOT)} or .eqy"
    if shutil.which("sby") is None:
        return False, "missing tool: sby"
    src = (dest / row["file"]).read_text()
    mod = re.search(r"^module\s+(\w+)", src, re.M).group(1)
    gate = dest / "equiv" / f"{mod}_mut.sv"
    gate.parent.mkdir(parents=True, exist_ok=True)
    gate.write_text(re.sub(rf"^module\s+{mod}\b", f"module {mod}_mut", src, count=1,
                           flags=re.M))
    sby = dest / "equiv" / f"{row['id']}.sby"
    sby.write_text(tmpl.read_text().replace("{root}", str(ROOT)).replace("{gate}", str(gate)))
    try:
        res = subprocess.run(["sby", "-f", sby.name], cwd=sby.parent, stdout=subprocess.PIPE,
                             stderr=subprocess.STDOUT, text=True, timeout=900, check=False)
    except subprocess.TimeoutExpired:
        return False, "proof time-out"
    (dest / "equiv" / "sby.log").write_text(res.stdout)
    tasks = re.findall(r"\[(\S+)\] DONE \((\w+)", res.stdout)
    ok = res.returncode == 0 and tasks and all(st == "PASS" for _, st in tasks)
    return ok, ", ".join(f"{t} {st}" for t, st in tasks) or "no result"


def prove_eqy(dest, row, tmpl):
    if shutil.which("eqy") is None:
        return False, "missing tool: eqy"
    work = dest / "equiv"
    work.mkdir(parents=True, exist_ok=True)
    cfg = work / tmpl.name
    cfg.write_text(tmpl.read_text().replace("{root}", str(ROOT))
                   .replace("{gate}", str(dest / row["file"])))
    try:
        res = subprocess.run(["eqy", "-f", cfg.name], cwd=work, stdout=subprocess.PIPE,
                             stderr=subprocess.STDOUT, text=True, timeout=900, check=False)
    except subprocess.TimeoutExpired:
        return False, "proof time-out"
    (work / "eqy.log").write_text(res.stdout)
    done = re.findall(r"DONE \((\w+)", res.stdout)
    ok = res.returncode == 0 and done[-1:] == ["PASS"]
    return ok, f"eqy {done[-1] if done else 'no result'}"


def run_mutant(row, all_tests=False, tests=None):
    dest = OUT / row["id"]
    make_copy(dest)
    apply_mutant(dest, row)
    names = [row["test"]]
    if all_tests:
        names += sorted(t for t, g in tests.items()
                        if g == tests[row["test"]] and t != row["test"])
    verdicts, secs = run_in_copy(dest, names)
    verdict, detail = verdicts[row["test"]]
    if verdict == "pass":
        verdict = "survived"
    elif verdict == "fail":
        verdict = "killed"
    others = sorted(t for t in names[1:] if verdicts[t][0] == "fail")
    if all_tests:
        detail += f" [also failing: {' '.join(others) or 'none'}]"
    if row["status"] == "equivalent":
        ok, why = prove_equivalent(dest, row)
        detail += f" [proof: {why}]"
        if not ok and verdict == "survived":
            verdict = "error"
    return row["id"], verdict, detail, secs


def main(argv):
    if argv[:1] == ["--candidates"]:
        print("\n".join(candidates()))
        return 0
    if argv[:1] == ["--draw"]:
        draw(int(argv[1]) if len(argv) > 1 else 100)
        return 0
    if shutil.which("verilator") is None:
        print("missing tool: verilator")
        return 1
    all_tests = "--all-tests" in argv
    argv = [a for a in argv if a != "--all-tests"]
    rows = read_table()
    tests = read_tests()
    mutants = [r for r in rows if not r["status"].startswith("skipped")]
    if argv:
        unknown = set(argv) - {r["id"] for r in mutants}
        if unknown:
            print(f"unknown mutant ids: {' '.join(sorted(unknown))}")
            return 1
        mutants = [r for r in mutants if r["id"] in argv]
    fails = []
    waived = [r for r in rows if r["status"].startswith("waived")]
    if len(waived) > MAX_WAIVED:
        fails.append(f"{len(waived)} waivers, at most {MAX_WAIVED} allowed")
    for r in mutants:
        if r["status"] not in ("killed", "equivalent", "waived"):
            fails.append(f"{r['id']}: unknown status '{r['status']}'")
        if r["status"] in ("equivalent", "waived") and not r["note"].strip():
            fails.append(f"{r['id']}: {r['status']} without its proof or reason")
    runnable = []
    for r in mutants:
        if r["test"] not in tests:
            fails.append(f"{r['id']}: test {r['test']} is in no tests.txt")
            continue
        why = stale(r)
        if why:
            fails.append(f"{r['id']}: stale table line: {why}")
        else:
            runnable.append(r)
    OUT.mkdir(parents=True, exist_ok=True)
    t0 = time.time()
    results = {}
    with cf.ThreadPoolExecutor(max_workers=PARALLEL) as pool:
        base_fut = pool.submit(run_baseline, {r["test"] for r in runnable})
        futs = [pool.submit(run_mutant, r, all_tests, tests) for r in runnable]
        for fut in cf.as_completed(futs):
            mid, verdict, detail, secs = fut.result()
            results[mid] = (verdict, detail)
            print(f"{mid}: {verdict} ({secs:.0f} s){': ' + detail if detail else ''}",
                  flush=True)
        base, base_secs = base_fut.result()
    for t, (verdict, detail) in sorted(base.items()):
        print(f"unmutated {t}: {verdict}{': ' + detail if detail else ''}")
        if verdict != "pass":
            fails.append(f"unmutated test {t} does not pass ({detail or verdict})")
    lines = ["\t".join(("id", "file", "line", "test", "status", "verdict", "detail"))]
    counts = {}
    for r in runnable:
        verdict, detail = results[r["id"]]
        counts[verdict] = counts.get(verdict, 0) + 1
        lines.append("\t".join((r["id"], r["file"], str(r["line"]), r["test"], r["status"],
                                verdict, detail)))
        if verdict == "error":
            fails.append(f"{r['id']}: error: {detail}")
        elif verdict == "survived" and r["status"] not in ("equivalent", "waived"):
            fails.append(f"{r['id']}: survived {r['test']} with no recorded proof or waiver")
        elif verdict == "killed" and r["status"] != "killed":
            fails.append(f"{r['id']}: killed but recorded as {r['status']}: update the table")
    (OUT / "results.tsv").write_text("\n".join(lines) + "\n")
    summary = ", ".join(f"{n} {v}" for v, n in sorted(counts.items()))
    print(f"mutants: {len(runnable)} run ({summary}) in {time.time() - t0:.0f} s; "
          f"results in build/mutants/results.tsv")
    for f in fails:
        print(f"FAIL {f}")
    return 1 if fails else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
