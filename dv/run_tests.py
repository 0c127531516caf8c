#!/usr/bin/env python3
"""Build and run every self-checking test listed in dv/**/tests.txt with Verilator.

Each line of a tests.txt: <test-name> <tb-top-module> <filelist.f> [plusargs...]
A test passes when the simulation exits 0, prints "TEST PASSED" and prints no "%Error".
Tests named in dv/known_failures.txt are run and reported; their failure does not fail the run.
Closing line: "<N> passed, <M> failed (<K> of the failures are listed known issues)".
Every build but the Phone top level is instrumented for line and branch coverage
(--coverage-line) and every test writes its coverage data to build/test/cov/<build>/<test>.dat;
top-level builds (dv/top/*.f) also carry the functional coverage of the covergroups
(--coverage-user). The file of a failed test is removed, so only passing tests count.
dv/cov_check.py checks the cover points and dv/coverage/cov_report.py the line and branch
coverage of rtl/. A build re-verilates every time and recompiles only the generated files whose
contents changed (build/test/<top>__<file list>/ keeps the model between runs).
Builds and simulations share one pool: a bench's tests start as soon as it is built, longest
first by the wall times of dv/test_times.txt (a copy of the build/test/times.txt that every run
writes; scheduling only). With ARP_FORMAL_RUN set (make sets it when formal is among its goals)
a full run also runs the formal proofs in the pool, for dv/formal/run_formal.py to report; with
ARP_TEST_RUN set (make sets it when mutants is among its goals) a full run records each test's
verdict in build/test/results.txt, where dv/mutants/run_mutants.py finds the unmutated runs of
its named tests.
"""
import concurrent.futures as cf
import filecmp
import hashlib
import os
import pathlib
import re
import shutil
import subprocess
import statistics
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "test"
COV = BUILD / "cov"
TIMES = [ROOT / "dv" / "test_times.txt", BUILD / "times.txt"]  # the later file wins
RESULTS = BUILD / "results.txt"  # verdicts of a full run, named by ARP_TEST_RUN
TEST_TIMEOUT_S = 900
# Verilator's -j, which also fixes how the generated files are grouped; ARP_MAKE_JOBS sets the
# compiler processes of a build (default the same, at most the CPUs the runner may use)
BUILD_JOBS = "4"
# --binary without its --build: build() runs make itself, after copying in only the generated
# files that changed
# Generated functions split at 2,000 statements (Verilator's default: 20,000): the compiler's
# time grows faster than a function's size (alias walks, vectorization), and the same
# statements in the same order run as before
VERILATOR_FLAGS = [
    "--cc", "--exe", "--main", "--timing", "--assert", "--timescale", "1ns/1ps",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-assign", "unique", "--x-initial", "unique", "--x-initial-edge",
    "-j", BUILD_JOBS, "--output-split-cfuncs", "2000",
]
# -O1, but the code that runs once (constructors, the coverage points' set-up: one function of
# thousands of lines in the Bring-up build, ten minutes of the compiler at -O1) unoptimized
MAKE_OPT = ["OPT_FAST=-O1", "OPT_GLOBAL=-O1", "OPT_SLOW=-O0"]
# The Phone top-level build: the largest model, whose tests are most of the suite's simulation
# time, and whose build is the run's critical path (every Phone test waits for it). Its
# per-evaluation code and the Verilator runtime at -O2, where the compiler inlines the runtime's
# small helpers (wide-word selects, class reference counts, container access), which -O1 leaves
# as calls; split into more files than the other builds, compiled by up to PHONE_MAKE_JOBS
# processes, so that its compile spreads over the CPUs while little else can run. Without the
# superword vectorizer that gcc 12 runs at -O2: a quarter to a half of the compiler's time on
# these files, for straight-line code of scalar fields
PHONE_FLIST = "dv/top/tb_phone.f"
PHONE_GROUPS = "12"
PHONE_MAKE_JOBS = 8
PHONE_MAKE_OPT = ["OPT_FAST=-O2 -fno-tree-slp-vectorize", "OPT_GLOBAL=-O2", "OPT_SLOW=-O0"]


def usable_cpus():
    """The CPUs this process may run on (not the machine's count: taskset, cgroups)."""
    try:
        return max(1, len(os.sched_getaffinity(0)))
    except AttributeError:  # no affinity call on this platform
        return max(1, os.cpu_count() or 1)


def read_tests():
    tests = []
    for path in sorted(ROOT.glob("dv/**/tests.txt")):
        for num, line in enumerate(path.read_text().splitlines(), 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            if len(fields) < 3:
                sys.exit(f"{path}:{num}: unparsed line: {line}")
            tests.append({"name": fields[0], "top": fields[1], "flist": fields[2],
                          "args": fields[3:], "src": f"{path.relative_to(ROOT)}:{num}"})
    names = [t["name"] for t in tests]
    dups = sorted({n for n in names if names.count(n) > 1})
    if dups:
        sys.exit(f"duplicate test names: {' '.join(dups)}")
    return tests


def build_key(test):
    flist = re.sub(r"[^A-Za-z0-9]+", "_", test["flist"])
    return f"{test['top']}__{flist}"


# Line and branch coverage in the builds of make test itself, so that the coverage figures need
# no second run; the control file (read before the sources) keeps the points to the RTL. Not in
# the Phone top-level build: the same RTL as Bring-up's at a larger size, and by far the largest
# build, which the instrumentation would grow by about a quarter.
COVERAGE_FLAGS = ["--coverage-line", "dv/coverage/coverage.vlt"]
NO_LINE_COVERAGE = {"dv/top/tb_phone.f"}


def covered(flist):
    """Top-level builds carry the functional coverage that dv/cov_check.py checks."""
    return flist.startswith("dv/top/")


# The Verilator runtime (verilated.cpp and the other library files every model links) compiled
# once per compile command and copied into each model folder that needs it: the same command
# gives the same objects, which every bench otherwise compiled again
RUNTIME = BUILD / "runtime"


def runtime_objects(mdir, top):
    """The runtime library objects of the model in mdir (its VM_GLOBAL lists)."""
    text = (mdir / f"V{top}_classes.mk").read_text()
    names = []
    for var in ("VM_GLOBAL_FAST", "VM_GLOBAL_SLOW"):
        m = re.search(rf"^{var} \+= \\\n((?:  \S+ \\\n)*)", text, re.M)
        names += re.findall(r"^  (\S+) \\$", m.group(1), re.M) if m else []
    return [f"{n}.o" for n in names]


def runtime_cache(mdir, top, make_opt):
    """The objects and the cache folder named by a hash of the commands that compile them (make
    -n -B: the compiler, its options and sources, as this model's makefile gives them), the
    compiler's version and the runtime's sources and headers (an updated Verilator or compiler
    at the same path compiles them again)."""
    objs = runtime_objects(mdir, top)
    res = subprocess.run(["make", "-n", "-B", "-C", str(mdir), "-f", f"V{top}.mk", *make_opt,
                          *objs], stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                         check=False)
    root = re.search(r"^VERILATOR_ROOT = (\S+)$", (mdir / f"V{top}.mk").read_text(), re.M)
    if res.returncode != 0 or not objs or not root:
        return objs, None
    cmds = [ln for ln in res.stdout.splitlines() if not ln.startswith("make")]
    key = hashlib.sha256("\n".join(cmds).encode())
    cxx = {ln.split()[0] for ln in cmds if ln.strip()}
    for tool in sorted(cxx):
        ver = subprocess.run([tool, "--version"], stdout=subprocess.PIPE,
                             stderr=subprocess.STDOUT, text=True, check=False)
        key.update(ver.stdout.encode())
    for src in sorted(pathlib.Path(root.group(1), "include").glob("*.[ch]*")):
        key.update(src.name.encode() + src.read_bytes())
    return objs, RUNTIME / key.hexdigest()[:16]


def runtime_in(mdir, top, objs, cache):
    """Copies the cached runtime objects into mdir where they are missing or older than the
    makefile they depend on (a copy is newer than both, so make takes it as built)."""
    if cache is None or not all((cache / o).is_file() for o in objs):
        return
    mk = (mdir / f"V{top}.mk").stat().st_mtime
    for o in objs:
        if not (mdir / o).exists() or (mdir / o).stat().st_mtime < mk:
            shutil.copyfile(cache / o, mdir / o)


def runtime_out(mdir, objs, cache):
    """Stores the runtime objects of a successful build, once per command set."""
    if cache is None or cache.exists() or not all((mdir / o).is_file() for o in objs):
        return
    tmp = cache.with_name(f"{cache.name}.{os.getpid()}.{id(objs)}")
    shutil.rmtree(tmp, ignore_errors=True)
    tmp.mkdir(parents=True)
    for o in objs:
        shutil.copyfile(mdir / o, tmp / o)
    try:
        tmp.rename(cache)
    except OSError:  # another build stored them first
        shutil.rmtree(tmp, ignore_errors=True)


def build(key, top, flist):
    """Verilate into a staging folder, then copy into the model folder only the files whose
    contents changed, so that make recompiles only those (a one-line RTL change rebuilds a few
    files; an unchanged tree only re-verilates). A copy of a model folder (the mutant runner's)
    rebuilds the same way."""
    mdir = BUILD / key
    stage = BUILD / f"{key}.stage"
    log = BUILD / "logs" / f"build_{key}.log"
    cov = [] if flist in NO_LINE_COVERAGE else list(COVERAGE_FLAGS)
    cov += ["--coverage-user"] if covered(flist) else []
    phone = flist == PHONE_FLIST
    groups = ["--output-groups", PHONE_GROUPS] if phone else []
    make_opt = PHONE_MAKE_OPT if phone else MAKE_OPT
    jobs = min(PHONE_MAKE_JOBS if phone else int(BUILD_JOBS), usable_cpus())
    cmd = ["verilator", *VERILATOR_FLAGS, *groups, *cov, "--top-module", top, "-f", flist,
           "-Mdir", str(stage)]
    t0 = time.time()
    shutil.rmtree(stage, ignore_errors=True)
    res = subprocess.run(cmd, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                         text=True, check=False)
    out, ok = " ".join(cmd) + "\n" + res.stdout, res.returncode == 0
    exe = mdir / f"V{top}"
    if ok:
        mdir.mkdir(parents=True, exist_ok=True)
        changed = [f for f in stage.iterdir()
                   if not (mdir / f.name).exists()
                   or not filecmp.cmp(f, mdir / f.name, shallow=False)]
        if changed:
            # A new archive and link: no object of an earlier file list is linked in
            for old in (exe, mdir / f"V{top}__ALL.a"):
                old.unlink(missing_ok=True)
        for f in changed:
            shutil.copyfile(f, mdir / f.name)
        # Objects and precompiled headers of other compiler options are not reused (the
        # compiler refuses a precompiled header of other options, and make would not see them)
        stamp = mdir / "make_opt.txt"
        if not stamp.exists() or stamp.read_text() != " ".join(make_opt):
            for old in [exe, *mdir.glob("*.o"), *mdir.glob("*.gch"), *mdir.glob("*.a")]:
                old.unlink(missing_ok=True)
            stamp.write_text(" ".join(make_opt))
        objs, cache = runtime_cache(mdir, top, make_opt)
        runtime_in(mdir, top, objs, cache)
        make = ["make", "-C", str(mdir), "-f", f"V{top}.mk", *make_opt,
                "-j", os.environ.get("ARP_MAKE_JOBS", str(jobs))]
        res = subprocess.run(make, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                             text=True, check=False)
        out += f"{len(changed)} generated files changed\n" + " ".join(make) + "\n" + res.stdout
        ok = res.returncode == 0 and exe.exists()
        if ok:
            runtime_out(mdir, objs, cache)
    shutil.rmtree(stage, ignore_errors=True)
    log.write_text(out)
    return key, ok, time.time() - t0


def run(test, exe):
    log = BUILD / "logs" / f"{test['name']}.log"
    cov_dir = COV / build_key(test)
    cov_dir.mkdir(parents=True, exist_ok=True)
    cov = cov_dir / f"{test['name']}.dat"
    if cov.exists():
        cov.unlink()
    seed = "1"
    for arg in test["args"]:
        if arg.startswith("+seed="):
            seed = arg.split("=", 1)[1]
    cmd = [str(exe), "+verilator+rand+reset+2", f"+verilator+seed+{seed}",
           f"+verilator+coverage+file+{cov}",
           *test["args"]]
    t0 = time.time()
    try:
        res = subprocess.run(cmd, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                             text=True, timeout=TEST_TIMEOUT_S, check=False)
        out, rc = res.stdout, res.returncode
    except subprocess.TimeoutExpired as exc:
        out = (exc.stdout or b"").decode(errors="replace") if isinstance(exc.stdout, bytes) \
            else (exc.stdout or "")
        out += f"\nwall-clock time-out after {TEST_TIMEOUT_S} s\n"
        rc = -1
    log.write_text(" ".join(cmd) + "\n" + out)
    passed = rc == 0 and "TEST PASSED" in out and "%Error" not in out
    if not passed and cov.exists():
        cov.unlink()
    return test["name"], passed, time.time() - t0


def read_times():
    times = {}
    for path in TIMES:
        if path.is_file():
            for line in path.read_text().splitlines():
                fields = line.split("#", 1)[0].split()
                if len(fields) == 2:
                    times[fields[0]] = float(fields[1])
    return times


def pool(tasks, slots, done_cb):
    """Runs every task (name, weight in slots, cost, the task it waits for or None, function)
    once that task is done, while the weights of the running tasks fit in slots; the ready task
    of the largest cost first. done_cb(task, result) as each ends."""
    pending = sorted(tasks, key=lambda t: -t[2])
    running, done = {}, set()
    with cf.ThreadPoolExecutor(max_workers=max(1, len(tasks))) as ex:
        while pending or running:
            free = slots - sum(t[1] for t in running.values())
            for t in list(pending):
                if (t[3] is None or t[3] in done) and (min(t[1], slots) <= free):
                    pending.remove(t)
                    free -= t[1]
                    running[ex.submit(t[4])] = t
            fin, _ = cf.wait(running, return_when=cf.FIRST_COMPLETED)
            for fut in fin:
                t = running.pop(fut)
                done.add(t[0])
                done_cb(t, fut.result())


def main():
    if shutil.which("verilator") is None:
        sys.exit("verilator not found")
    only = set(sys.argv[1:])
    tests = [t for t in read_tests() if not only or t["name"] in only]
    if not tests:
        sys.exit("no tests found")
    known_path = ROOT / "dv" / "known_failures.txt"
    known = set()
    if known_path.exists():
        for line in known_path.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                known.add(line.split()[0])
    (BUILD / "logs").mkdir(parents=True, exist_ok=True)
    if not only and COV.exists():
        # A full run rewrites the coverage of every test; nothing of an earlier run may count
        shutil.rmtree(COV)
    # ARP_JOBS: parallel builds (each Verilator -j 4) and twice as many simulations (a build
    # takes two of the 2 * ARP_JOBS slots, a simulation or proof one); default half the CPUs
    # this process may run on (its affinity mask, which taskset or a container's CPU set limits)
    jobs = int(os.environ.get("ARP_JOBS", "0")) or max(1, usable_cpus() // 2)
    times = read_times()
    est = {}
    for t in tests:
        est.setdefault(build_key(t), []).append(times.get(t["name"]))
    # A test without a recorded time costs the median of its bench's recorded tests (60 s while
    # fewer than five are recorded)
    known_t = {k: [v for v in vs if v is not None] for k, vs in est.items()}
    guess = {k: statistics.median(vs) if len(vs) >= 5 else 60.0 for k, vs in known_t.items()}
    cost = {t["name"]: times.get(t["name"], guess[build_key(t)]) for t in tests}

    built, results, took = {}, {}, {}
    tasks = []
    for t in tests:
        key = build_key(t)
        if key not in built:
            built[key] = None
            # A build's cost: its own time and its longest test's
            span = max(cost[u["name"]] for u in tests if build_key(u) == key)
            tasks.append((key, 2, times.get(key, 300.0) + span, None,
                          lambda k=key, t=t: build(k, t["top"], t["flist"])))
        tasks.append((t["name"], 1, cost[t["name"]], key,
                      lambda t=t: run(t, BUILD / build_key(t) / f"V{t['top']}")
                      if built[build_key(t)] else (t["name"], None, build_key(t))))
    formal_run = os.environ.get("ARP_FORMAL_RUN") if not only else None
    formal = []
    if formal_run:
        sys.path.insert(0, str(ROOT / "dv" / "formal"))
        import run_formal  # noqa: E402  (the proofs of make formal, reported by it)
        for proof, sby, task in run_formal.proof_tasks():
            name = f"formal:{proof}_{task}"
            tasks.append((name, 1, times.get(name, 300.0), None,
                          lambda a=(proof, sby, task): run_formal.run_task(*a)))

    def done(task, res):
        if task[0] in built:
            key, ok, secs = res
            built[key], took[key] = ok, secs
            print(f"build {key}: {'ok' if ok else 'FAILED'} ({secs:.0f} s)", flush=True)
        elif task[0].startswith("formal:"):
            formal.append(res)
            took[task[0]] = res[3]
            print(f"formal {res[0]} {res[1]}: {res[2]} ({res[3]:.0f} s)", flush=True)
        elif res[1] is None:
            results[res[0]] = False
            print(f"FAIL {res[0]} (build {res[2]} failed)", flush=True)
        else:
            name, ok, secs = res
            results[name], took[name] = ok, secs
            tag = "PASS" if ok else ("KNOWN-FAIL" if name in known else "FAIL")
            print(f"{tag} {name} ({secs:.0f} s)", flush=True)

    t0 = time.time()
    pool(tasks, 2 * jobs, done)
    if formal_run:
        run_formal.save(formal_run, formal)
    test_run = os.environ.get("ARP_TEST_RUN") if not only else None
    if test_run:
        # Each test's verdict in this make run, for the mutant runner's unmutated check
        RESULTS.write_text("".join(f"{test_run}\t{n}\t{'pass' if ok else 'fail'}\n"
                                   for n, ok in sorted(results.items())))
    times.update(took)
    (BUILD / "times.txt").write_text(
        "# Wall seconds of each build, test and proof in the last run of dv/run_tests.py\n"
        + "".join(f"{k} {v:.0f}\n" for k, v in sorted(times.items())))
    passed = sum(1 for ok in results.values() if ok)
    failed = [n for n, ok in results.items() if not ok]
    known_failed = [n for n in failed if n in known]
    for name in sorted(known & {n for n, ok in results.items() if ok}):
        print(f"note: {name} is listed as a known failure but passed")
    print(f"run: {len(built)} builds, {len(results)} tests{', the proofs' if formal else ''} "
          f"in {time.time() - t0:.0f} s on {2 * jobs} slots")
    print(f"{passed} passed, {len(failed)} failed "
          f"({len(known_failed)} of the failures are listed known issues)")
    return 1 if len(failed) > len(known_failed) else 0


if __name__ == "__main__":
    sys.exit(main())
