#!/usr/bin/env python3
"""Check the top-level functional coverage: the requirements' proof of the power modes and the
other cover points the test plans list as covered.

Per configuration: every domain makes each of the twelve mode pairs, and a deny is seen at every
chain position (each device slot and a bridge slot) in both distributor modes.
Over the passing top-level tests of both configurations: each of the requirements' six corner
cases, dependency rows with 0, 1, 2 and 3 or more parents, every inrush contention level, every
decision and event of the AVS and governor reference models but those of features not yet in the
RTL, which are reported only, each energy budget decision kind and each energy state class
(covergroups); and from the tests' COVERAGE lines, a deny after partial acceptance in each
distributor mode, dependency chains of depth 1, 2, 3 and 4 or more, a dependency row refused as a
self dependency and one refused as a cycle; the security split's cover points (the security test
plan): each access class (RW, RO, W1C, CMD, CHECKED) and each resource class (public, secure only,
a secure resource's register, a non-secure resource's register, split, banked) by each world, each
violation kind, and each interrupt source seen pending on each line it can reach: every source
on irq_s_o, and every source that is not secure only on irq_ns_o (the thermal sources, AVS, GOV,
ENERGY, SYS, WKUP and DBG through the security tests sec_src_dvfs and sec_src_sys); and of
last-man-down cluster idle, every transition of the cluster
state table, each abort stage and a wake past the point of no return; and on each configuration
the wake-up timer's and the debug power requests' cover points (their models' counts in the
COVERAGE line of every test): a one-shot, a periodic and a late match, a catch-up run, a
timestamp LO read in the cycle after a carry and a pair read across one, a match of a non-secure
comparator and a mask bit dropped by the attribute; a debug request rising on a domain in OFF,
during an entry from ON and under dynamic mode, a software request below ON under the hold and an
acknowledge fall to the thermal emergency. Of the statistics unit and the trace buffer (the
COVERAGE obs line of each passing test of dv/tests/obs): an entry into every state class, a
DENIED and a FAULT result counted, a saturated counter read, a read and a class change of a
domain with its flush in each stage and a clear with its flush in flight, the trace records of
types 0 to 4 and 7 to 12 written (5 and 6 reported), a wrap, a trigger, each stop, a lost
record and a fetch holding a record write.

Merges the coverage data files of the passing tests of each configuration's top-level build
(build/test/cov/<build>/*.dat, written by dv/run_tests.py) with verilator_coverage, reads the
covergroup bins of the merged file and the COVERAGE lines of the same tests' logs, and fails
naming every hole. Missing data, a missing or unparsed COVERAGE line fails.
"""
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
COV = ROOT / "build" / "test" / "cov"
CONFIGS = {"phone": "tb_arp_pmu__dv_top_tb_phone_f", "bringup": "tb_arp_pmu__dv_top_tb_bringup_f"}
MODES = ["OFF", "MEM_RET", "FULL_RET", "ON"]
# Cross bin names of arp_coverage: x_pair d[<domain>]_x_f[<from>]_x_t[<to>] and
# x_deny <expander|sequencer>_x_p[<position>]
PAIR_RE = re.compile(r"\.x_pair\.d\[(\d+)\]_x_f\[(\d)\]_x_t\[(\d)\]$")
DENY_RE = re.compile(r"\.x_deny\.(expander|sequencer)_x_p\[(\d+)\]$")
# Coverpoint bins over both configurations: <coverpoint>.<bin>[<index>]
GLOBAL_BINS = {
    "corner case": (re.compile(r"\.cp_corner\.c\[(\d+)\]$"), [
        "wake in the cycle QACCEPTn falls", "deny after other devices accepted",
        "parent OFF and child ON requests in the same cycle",
        "critical thermal trip during a voltage raise", "PLL lock loss during a clock mux switch",
        "dependency reprogramming with transitions in flight"]),
    "dependency rows with parents": (re.compile(r"\.cp_npar\.n\[(\d+)\]$"),
                                     ["0", "1", "2", "3 or more"]),
    "inrush level (charging weight of the budget)": (re.compile(r"\.cp_lvl\.l\[(\d+)\]$"),
                                                     ["0", "up to 25 %", "up to 50 %",
                                                      "up to 75 %", "up to 100 %"]),
    # AVS and governor reference models (arp_avs_cov): each decision of the AVS loop and of the
    # governor, each AVS event, each up step (bins u[0] to u[3] are steps of 1 to 4 codes; a step
    # of 3 codes happens only when clamped at vmax, so it is not required: None)
    "AVS decision": (re.compile(r"\.cp_avs_dec\.a\[(\d+)\]$"), [
        "step up", "step down", "inside the band", "limit (below target at vmax)",
        "above the band at vmin", "round with a monitor timeout", "round abandoned",
        "step up onto vmax", "step down onto vmin"]),
    "AVS event": (re.compile(r"\.cp_avs_evt\.e\[(\d+)\]$"),
                  ["limit", "timeout", "bound", "none (the loop entered STOPPED)"]),
    "AVS up step taken": (re.compile(r"\.cp_avs_up\.u\[(\d)\]$"),
                          ["1 code", "2 codes", None, "4 codes"]),
    "governor decision": (re.compile(r"\.cp_gov_dec\.g\[(\d+)\]$"), [
        "up by step", "up by jump", "down", "up at the maximum (no request)",
        "down at the minimum (no request)", "window end in FAULT", "up run growing",
        "down run growing", "DVFS_REQ dropped while selected"]),
    # Energy unit (arp_en_cov): each budget decision kind and each state class entered
    "energy budget decision": (re.compile(r"\.cp_en_dec\.d\[(\d+)\]$"),
                               ["lowered", "over at the floor", "raised", "hold",
                                "under counting", "under at the top"]),
    "energy state class": (re.compile(r"\.cp_en_cls\.c\[(\d+)\]$"),
                           ["OFF", "MEM_RET", "FULL_RET", "ON_RUN", "ON_IDLE"]),
}
# COVERAGE lines of arp_coverage::report (counters without a covergroup)
LOG_DENY_RE = re.compile(r"^COVERAGE (\S+) deny +(expander|sequencer) positions:[ \d]* "
                         r"\(after partial acceptance (\d+)\)$")
LOG_DEP_RE = re.compile(r"^COVERAGE (\S+) dependency rows by parents 0/1/2/3\+: [\d ]+; "
                        r"depth 1/2/3/4\+: (\d+) (\d+) (\d+) (\d+); "
                        r"refused self (\d+) cycle (\d+)$")
LOG_SEC_ACC_RE = re.compile(r"^COVERAGE (\S+) security accesses by class secure/non-secure: "
                            r"([\d/ ]+); by resource: ([\d/ ]+); violations by kind: ([\d ]+)$")
LOG_SEC_IRQ_RE = re.compile(r"^COVERAGE (\S+) interrupt sources on irq_s_o/irq_ns_o: ([\d/ ]+)$")
SEC_CLASSES = ["RW", "RO", "W1C", "CMD", "CHECKED"]
SEC_RESOURCES = ["public", "secure only", "a secure resource's register",
                 "a non-secure resource's register", "split", "banked"]
SEC_VIOL_KINDS = ["read", "read with PSLVERR", "posted write of a secure register",
                  "checked write", "checked write with PSLVERR",
                  "a one in a secure field of a split register",
                  "a one in a secure-only source bit of IRQ_RAW"]
SEC_WORLDS = ["secure", "non-secure"]
SEC_SOURCES = ["DONE", "DENIED", "FAULT", "DEP_ERR", "INRUSH_CFG", "WAKE", "PLL", "DVFS",
               "THERM_WARN", "THERM_HOT", "THERM_CRIT", "SENSOR_FAIL", "DEVCH_TO", "FCLR_DONE",
               "FCLR_FAIL", "SEC_VIOL", "AVS", "GOV", "CLUSTER", "ENERGY", "SYS", "WKUP", "DBG"]
# (source, line): line 0 irq_s_o, 1 irq_ns_o
SEC_LINE_POINTS = ([(k, 0) for k in (0, 1, 2, 3, 4, 5, 6, 7, 12, 13, 14, 15, 18)] +
                   [(k, 1) for k in (0, 1, 2, 5, 6, 7, 12, 13, 14, 18)])
# The thermal sources (secure only) and AVS, GOV and ENERGY on both lines: sec_src_dvfs
SEC_LINE_POINTS += [(8, 0), (9, 0), (10, 0), (11, 0), (16, 0), (16, 1), (17, 0), (17, 1),
                    (19, 0), (19, 1)]
# SYS (secure only) on irq_s_o, WKUP and DBG on both lines: reached by sec_src_sys
SEC_LINE_POINTS += [(20, 0), (21, 0), (21, 1), (22, 0), (22, 1)]
LOGS = ROOT / "build" / "test" / "logs"
# Cluster cover points no passing test reaches yet (each with its reason in the README's known
# issues): reported, not checked, until then. None: every point of the cluster test plan is
# reached by a passing test of the suite.
CLUSTER_PENDING = set()
# Last-man-down cluster idle (arp_cluster_cov::line): transitions of the cluster state table, the
# abort stages, a wake past the point of no return
LOG_CLUSTER_RE = re.compile(r"^COVERAGE (\S+) cluster transitions:((?: \d+){10}); "
                            r"abort stages 1-5:((?: \d+){5}); past the point of no return (\d+)$")
CLUSTER_TR = ["IDLE to RUN", "RUN to COUNT", "RUN to HOLD", "COUNT to RUN", "COUNT to HOLD",
              "HOLD to RUN by a member", "HOLD to RUN by a deny or fault",
              "COUNT or HOLD to RUN by a change of the cluster domain or member set",
              "to IDLE by the enable", "to IDLE by an error"]
CLUSTER_STAGES = ["DEVCH", "CLK_STOP", "ISO", "SAVE", "RST"]
# Wake-up timer and debug power requests (arp_coverage::report): points per configuration
LOG_WKDV_RE = re.compile(r"^COVERAGE (\S+) wkup oneshot (\d+) periodic (\d+) past (\d+) "
                         r"catchup (\d+) carry_read (\d+) carry_pair (\d+) ns_match (\d+) "
                         r"attr_mask (\d+); dbg off (\d+) entry (\d+) swoff (\d+) dyn (\d+) "
                         r"emerg (\d+) sleep (\d+) sysentry (\d+) clu_dom (\d+) "
                         r"clu_mem (\d+) fault (\d+) fault_in (\d+) fclr (\d+)$")
WKDV_POINTS = ["timer one-shot match", "timer periodic match", "timer late match (value in the "
               "past)", "timer catch-up run", "timestamp LO read in the cycle after a carry",
               "timestamp pair read across a carry", "match of a non-secure comparator",
               "wake mask bit dropped by the attribute", "debug request on a domain in OFF",
               "debug request during an entry from ON", "software request below ON under the "
               "debug hold", "debug request under dynamic mode",
               "debug acknowledge fall to the emergency",
               "debug request during system sleep (row mode below ON)",
               "sleep entry with a debug request on a domain the row takes below ON",
               "debug request on a cluster domain under its cluster hold",
               "debug request on a member with its cluster domain held",
               "debug request on a domain in FAULT", "FAULT entered under the debug hold",
               "FAULT cleared under the debug hold"]
LOG_CFG_RE = re.compile(r"^TEST \S+ configuration (\S+)$")
# System power-state controller (arp_ref_sys::cov_line), per configuration: every row reached by
# a move or an exit, entered as the sleep row and left by a wake; each wake cause; each partial
# outcome (sleep entry held or returned, software move held or returned); an entry reversed
LOG_SYS_RE = re.compile(r"^COVERAGE (\S+) sys rows moved:((?: \d+)+); rows slept:((?: \d+)+); "
                        r"rows left:((?: \d+)+); causes:((?: \d+){5}); partial:((?: \d+){4}); "
                        r"reversals: (\d+)$")
SYS_CAUSES = ["wake input", "wake-up timer match", "interrupt line", "request withdrawn",
              "return after a partial entry"]
SYS_PARTIAL = ["sleep entry held", "sleep entry returned", "software move held",
               "software move returned"]


def pairs(text):
    """'a/b c/d' -> [(a, b), (c, d)]"""
    return [tuple(int(x) for x in p.split("/")) for p in text.split()]


def check_sec(tests):
    """The security split's cover points, from each passing top-level test's COVERAGE lines."""
    holes = []
    cls = [[0, 0] for _ in SEC_CLASSES]
    res = [[0, 0] for _ in SEC_RESOURCES]
    viol = [0] * len(SEC_VIOL_KINDS)
    src = [[0, 0] for _ in SEC_SOURCES]
    for test in sorted(tests):
        log = LOGS / f"{test}.log"
        text = log.read_text(errors="replace").splitlines() if log.exists() else []
        n_acc = n_irq = 0
        for line in text:
            m = LOG_SEC_ACC_RE.match(line)
            if m:
                c, r, v = pairs(m.group(2)), pairs(m.group(3)), m.group(4).split()
                if len(c) != len(SEC_CLASSES) or len(r) != len(SEC_RESOURCES) or \
                        len(v) != len(SEC_VIOL_KINDS):
                    holes.append(f"{test}: security access COVERAGE line unparsed in {log}")
                    continue
                for i, (a, b) in enumerate(c):
                    cls[i][0] += a
                    cls[i][1] += b
                for i, (a, b) in enumerate(r):
                    res[i][0] += a
                    res[i][1] += b
                viol = [x + int(y) for x, y in zip(viol, v)]
                n_acc += 1
            m = LOG_SEC_IRQ_RE.match(line)
            if m:
                q = pairs(m.group(2))
                if len(q) != len(SEC_SOURCES):
                    holes.append(f"{test}: interrupt source COVERAGE line unparsed in {log}")
                    continue
                for i, (a, b) in enumerate(q):
                    src[i][0] += a
                    src[i][1] += b
                n_irq += 1
        if n_acc != 1 or n_irq != 1:
            holes.append(f"{test}: security COVERAGE lines missing or unparsed in {log}")
    for i, name in enumerate(SEC_CLASSES):
        for w, world in enumerate(SEC_WORLDS):
            if cls[i][w] == 0:
                holes.append(f"security: no {world} access of class {name}")
    for i, name in enumerate(SEC_RESOURCES):
        for w, world in enumerate(SEC_WORLDS):
            if res[i][w] == 0:
                holes.append(f"security: no {world} access of {name}")
    for i, name in enumerate(SEC_VIOL_KINDS):
        if viol[i] == 0:
            holes.append(f"security: no violation of kind \"{name}\"")
    for k, line in SEC_LINE_POINTS:
        if src[k][line] == 0:
            holes.append(f"security: source {SEC_SOURCES[k]} never seen pending on "
                         f"{'irq_ns_o' if line else 'irq_s_o'}")
    print("coverage security: classes by world " +
          " ".join(f"{n} {a}/{b}" for n, (a, b) in zip(SEC_CLASSES, cls)) +
          "; violation kinds " + " ".join(map(str, viol)) + "; sources on the lines " +
          " ".join(f"{SEC_SOURCES[k]}:{'ns' if line else 's'} {src[k][line]}"
                   for k, line in SEC_LINE_POINTS))
    return holes


def read_bins(path):
    bins = {}
    for line in path.read_text(errors="replace").splitlines():
        m = re.match(r"C '(.*)' (\d+)$", line)
        if not m:
            continue
        fields = dict(kv.split("\x02", 1) for kv in m.group(1).split("\x01") if "\x02" in kv)
        name = fields.get("h")
        if name:
            bins[name] = bins.get(name, 0) + int(m.group(2))
    return bins


def check(cfg, key, all_bins, tests):
    files = sorted((COV / key).glob("*.dat"))
    if not files:
        return [f"{cfg}: no coverage data (no passing top-level test wrote {COV / key}/*.dat)"]
    tests += [f.stem for f in files]
    merged = COV / f"{key}.merged.dat"
    res = subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, files)],
                         stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                         check=False)
    if res.returncode != 0 or not merged.exists():
        return [f"{cfg}: verilator_coverage merge failed: {res.stdout.strip()}"]
    bins = read_bins(merged)
    for name, count in bins.items():
        all_bins[name] = all_bins.get(name, 0) + count
    pairs = {}
    denies = {}
    for name, count in bins.items():
        m = PAIR_RE.search(name)
        if m:
            d, f, t = map(int, m.groups())
            if f != t:
                pairs[(d, f, t)] = pairs.get((d, f, t), 0) + count
            continue
        m = DENY_RE.search(name)
        if m:
            key = (m.group(1), int(m.group(2)))
            denies[key] = denies.get(key, 0) + count
    holes = []
    if not pairs:
        holes.append(f"{cfg}: no mode-pair bins in the coverage data")
    if not denies:
        holes.append(f"{cfg}: no deny-position bins in the coverage data")
    for (d, f, t), n in sorted(pairs.items()):
        if n == 0:
            holes.append(f"{cfg}: PD{d} {MODES[f]} -> {MODES[t]} never completed")
    for (mode, p), n in sorted(denies.items()):
        if n == 0:
            holes.append(f"{cfg}: no deny at chain position {p} in {mode} mode")
    n_dom = len({d for d, _, _ in pairs})
    hit_p = sum(1 for n in pairs.values() if n)
    hit_d = sum(1 for n in denies.values() if n)
    print(f"coverage {cfg}: {len(files)} tests, mode pairs {hit_p}/{len(pairs)} over {n_dom} "
          f"domains, deny positions {hit_d}/{len(denies)}")
    return holes


def check_global(bins):
    holes = []
    for what, (regex, names) in GLOBAL_BINS.items():
        hits = [0] * len(names)
        seen = set()
        for name, count in bins.items():
            m = regex.search(name)
            if m and int(m.group(1)) < len(names):
                seen.add(int(m.group(1)))
                hits[int(m.group(1))] += count
        for i, n in enumerate(names):
            if n is None:
                continue
            if i not in seen:
                holes.append(f"{what} \"{n}\": no bin in the coverage data")
            elif hits[i] == 0:
                holes.append(f"{what} \"{n}\": never hit")
        print(f"coverage {what}: " +
              ", ".join(f"{n} {h}" for n, h in zip(names, hits) if n is not None))
    return holes


def check_logs(tests):
    """The COVERAGE lines each passing top-level test printed (its log, build/test/logs)."""
    holes = []
    cl_tr = [0] * len(CLUSTER_TR)
    cl_stage = [0] * len(CLUSTER_STAGES)
    cl_past = 0
    partial = {"expander": 0, "sequencer": 0}
    depth = [0, 0, 0, 0]
    refused = [0, 0]
    for test in sorted(tests):
        log = LOGS / f"{test}.log"
        text = log.read_text(errors="replace").splitlines() if log.exists() else []
        n_deny = n_dep = n_cl = 0
        for line in text:
            m = LOG_CLUSTER_RE.match(line)
            if m:
                cl_tr = [a + int(b) for a, b in zip(cl_tr, m.group(2).split())]
                cl_stage = [a + int(b) for a, b in zip(cl_stage, m.group(3).split())]
                cl_past += int(m.group(4))
                n_cl += 1
            m = LOG_DENY_RE.match(line)
            if m:
                partial[m.group(2)] += int(m.group(3))
                n_deny += 1
            m = LOG_DEP_RE.match(line)
            if m:
                depth = [a + int(b) for a, b in zip(depth, m.groups()[1:5])]
                refused = [refused[0] + int(m.group(6)), refused[1] + int(m.group(7))]
                n_dep += 1
        if n_deny != 2 or n_dep != 1 or n_cl != 1:
            holes.append(f"{test}: COVERAGE lines missing or unparsed in {log}")
    for mode, n in partial.items():
        if n == 0:
            holes.append(f"no deny after partial acceptance in {mode} mode")
    for i, n in enumerate(depth):
        if n == 0:
            holes.append(f"no dependency chain of depth {['1', '2', '3', '4 or more'][i]}")
    # A refused row is classified from the row written: a self dependency (the row names its
    # own domain) and a cycle (another parent has the domain as an ancestor) are points apart
    if refused[0] == 0:
        holes.append("no dependency row refused as a self dependency")
    if refused[1] == 0:
        holes.append("no dependency row refused as a cycle")
    for name, n in zip(CLUSTER_TR, cl_tr):
        if n == 0 and name in CLUSTER_PENDING:
            print(f"coverage cluster state transition {name}: not reached, not checked "
                  "(a listed known issue)")
        elif n == 0:
            holes.append(f"cluster state transition {name}: never seen")
    for name, n in zip(CLUSTER_STAGES, cl_stage):
        if n == 0 and name in CLUSTER_PENDING:
            print(f"coverage cluster abort stage {name}: not reached, not checked "
                  "(a listed known issue)")
        elif n == 0:
            holes.append(f"cluster abort stage {name}: never seen")
    if cl_past == 0:
        holes.append("cluster wake past the point of no return: never seen")
    print("coverage cluster transitions: " +
          ", ".join(f"{n} {h}" for n, h in zip(CLUSTER_TR, cl_tr)) +
          "; abort stages: " + ", ".join(f"{n} {h}" for n, h in zip(CLUSTER_STAGES, cl_stage)) +
          f"; past the point of no return {cl_past}")
    print(f"coverage over {len(tests)} tests: deny after partial acceptance expander "
          f"{partial['expander']} sequencer {partial['sequencer']}; dependency depth 1/2/3/4+ "
          f"{' '.join(map(str, depth))}; refused self {refused[0]} cycle {refused[1]}")
    return holes


def check_wkdv(tests):
    """The timer and debug request cover points, per configuration, from each passing top-level
    test's COVERAGE line (every top-level test prints one)."""
    holes = []
    sums = {cfg: [0] * len(WKDV_POINTS) for cfg in CONFIGS}
    for test in sorted(tests):
        log = LOGS / f"{test}.log"
        text = log.read_text(errors="replace").splitlines() if log.exists() else []
        cfg = None
        n = 0
        for line in text:
            m = LOG_CFG_RE.match(line)
            if m:
                cfg = m.group(1)
            m = LOG_WKDV_RE.match(line)
            if m and cfg in sums:
                sums[cfg] = [a + int(b) for a, b in zip(sums[cfg], m.groups()[1:])]
                n += 1
        if n != 1:
            holes.append(f"{test}: timer and debug COVERAGE line missing or unparsed in {log}")
    for cfg, counts in sums.items():
        for name, c in zip(WKDV_POINTS, counts):
            if c == 0:
                holes.append(f"{cfg}: {name}: never seen")
        print(f"coverage {cfg} timer and debug requests: " +
              ", ".join(f"{name} {c}" for name, c in zip(WKDV_POINTS, counts)))
    return holes


def check_sys(tests):
    """The system state controller's cover points, per configuration, from each passing
    top-level test's COVERAGE sys line."""
    holes = []
    for cfg in CONFIGS:
        moved = slept = left = None
        causes = [0] * len(SYS_CAUSES)
        part = [0] * len(SYS_PARTIAL)
        rev = 0
        for test in sorted(t for t in tests if cfg in t.split("_")):
            log = LOGS / f"{test}.log"
            text = log.read_text(errors="replace").splitlines() if log.exists() else []
            n = 0
            for line in text:
                m = LOG_SYS_RE.match(line)
                if not m:
                    continue
                n += 1
                v = [[int(x) for x in m.group(i).split()] for i in (2, 3, 4)]
                if moved is None:
                    moved, slept, left = [0] * len(v[0]), [0] * len(v[1]), [0] * len(v[2])
                moved = [a + b for a, b in zip(moved, v[0])]
                slept = [a + b for a, b in zip(slept, v[1])]
                left = [a + b for a, b in zip(left, v[2])]
                causes = [a + int(b) for a, b in zip(causes, m.group(5).split())]
                part = [a + int(b) for a, b in zip(part, m.group(6).split())]
                rev += int(m.group(7))
            if n != 1:
                holes.append(f"{test}: COVERAGE sys line missing or unparsed in {log}")
        if moved is None:
            holes.append(f"{cfg}: no COVERAGE sys line")
            continue
        for what, hits in (("reached by a move or an exit", moved),
                           ("entered as the sleep row", slept), ("left by a wake", left)):
            for r, n in enumerate(hits):
                if n == 0:
                    holes.append(f"{cfg}: system row {r} never {what}")
        for name, n in zip(SYS_CAUSES, causes):
            if n == 0:
                holes.append(f"{cfg}: system wake cause {name}: never seen")
        for name, n in zip(SYS_PARTIAL, part):
            if n == 0:
                holes.append(f"{cfg}: system partial outcome {name}: never seen")
        if rev == 0:
            holes.append(f"{cfg}: no sleep entry reversed by a wake")
        print(f"coverage system state {cfg}: rows moved {moved}, slept {slept}, left {left}; "
              "causes " + ", ".join(f"{c} {n}" for c, n in zip(SYS_CAUSES, causes)) +
              "; partial " + ", ".join(f"{c} {n}" for c, n in zip(SYS_PARTIAL, part)) +
              f"; reversals {rev}")
    return holes


# Statistics unit and trace buffer (dv/tests/obs; the observability test plan): the COVERAGE obs
# line of each passing test of that list, summed over both configurations
LOG_OBS_RE = re.compile(r"^COVERAGE (\S+) obs classes((?: \d+){5}); results((?: \d+){3}); "
                        r"types((?: \d+){13}); wrap (\d+) trigger (\d+) stop_full (\d+) "
                        r"stop_trig (\d+) lost (\d+); flush reads((?: \d+){4}); "
                        r"flush changes((?: \d+){4}); clear in flush (\d+); saturated (\d+); "
                        r"fetch holds (\d+)$")
OBS_CLASSES = ["OFF", "MEM_RET", "FULL_RET", "ON_RUN", "ON_IDLE"]
# Results counted: ABORTED is reported only (the test that makes aborts leaves statistics off)
OBS_RESULTS = ["DENIED", None, "FAULT"]
# Record types required: every type (3 to 6 by top_trace_types_*, 11 and 12 by
# top_trace_cmdroop_*)
OBS_TYPES_REQUIRED = list(range(13))
OBS_STAGES = ["ISSUE", "ADD", "INC", "WR"]


def check_obs(tests):
    """The statistics unit's and the trace buffer's cover points, from the COVERAGE obs line of
    every passing test of dv/tests/obs."""
    holes = []
    obs = [t for t in tests if t.startswith("top_stats_") or t.startswith("top_trace_")]
    if not obs:
        return ["no passing statistics or trace test"]
    cls = [0] * 5
    res = [0] * 3
    types = [0] * 13
    single = {"wrap": 0, "trigger": 0, "stop when full": 0, "stop by the trigger": 0,
              "lost record": 0, "clear with the domain's flush in flight": 0,
              "saturated counter read": 0, "fetch holding a record write": 0}
    rd_st = [0] * 4
    chg_st = [0] * 4
    for test in sorted(obs):
        log = LOGS / f"{test}.log"
        text = log.read_text(errors="replace").splitlines() if log.exists() else []
        n = 0
        for line in text:
            m = LOG_OBS_RE.match(line)
            if not m:
                continue
            n += 1
            cls = [a + int(b) for a, b in zip(cls, m.group(2).split())]
            res = [a + int(b) for a, b in zip(res, m.group(3).split())]
            types = [a + int(b) for a, b in zip(types, m.group(4).split())]
            for k, g in zip(["wrap", "trigger", "stop when full", "stop by the trigger",
                             "lost record"], range(5, 10)):
                single[k] += int(m.group(g))
            rd_st = [a + int(b) for a, b in zip(rd_st, m.group(10).split())]
            chg_st = [a + int(b) for a, b in zip(chg_st, m.group(11).split())]
            single["clear with the domain's flush in flight"] += int(m.group(12))
            single["saturated counter read"] += int(m.group(13))
            single["fetch holding a record write"] += int(m.group(14))
        if n != 1:
            holes.append(f"{test}: COVERAGE obs line missing or unparsed in {log}")
    for name, c in zip(OBS_CLASSES, cls):
        if c == 0:
            holes.append(f"statistics: no entry into {name} counted")
    for name, c in zip(OBS_RESULTS, res):
        if name is not None and c == 0:
            holes.append(f"statistics: no {name} result counted")
    for t in OBS_TYPES_REQUIRED:
        if types[t] == 0:
            holes.append(f"trace: no record of type {t} written")
    for k, c in single.items():
        if c == 0:
            holes.append(f"statistics and trace: no {k}")
    for name, a, b in zip(OBS_STAGES, rd_st, chg_st):
        # A read takes the RAM port in its own cycle: no flush issues then (no read in ISSUE)
        if a == 0 and name != "ISSUE":
            holes.append(f"statistics: no read with the domain's flush in {name}")
        if b == 0:
            holes.append(f"statistics: no class change with the domain's flush in {name}")
    print("coverage statistics and trace: entries " +
          ", ".join(f"{n} {c}" for n, c in zip(OBS_CLASSES, cls)) +
          f"; results DENIED {res[0]} ABORTED {res[1]} (reported only) FAULT {res[2]}; "
          "record types " + " ".join(f"{i}:{c}" for i, c in enumerate(types)) +
          f" (required {OBS_TYPES_REQUIRED}); " +
          ", ".join(f"{k} {c}" for k, c in single.items()) +
          "; reads in flush stages " + " ".join(str(x) for x in rd_st) +
          "; class changes in flush stages " + " ".join(str(x) for x in chg_st))
    return holes


def main():
    if shutil.which("verilator_coverage") is None:
        sys.exit("verilator_coverage not found")
    holes = []
    all_bins = {}
    tests = []
    for cfg, key in CONFIGS.items():
        holes += check(cfg, key, all_bins, tests)
    holes += check_global(all_bins)
    holes += check_logs(tests)
    holes += check_sec(tests)
    holes += check_wkdv(tests)
    holes += check_sys(tests)
    holes += check_obs(tests)
    for h in holes:
        print(f"COVERAGE HOLE {h}")
    print("coverage check: " + ("FAILED" if holes else "passed"))
    return 1 if holes else 0


if __name__ == "__main__":
    sys.exit(main())
