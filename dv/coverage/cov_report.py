#!/usr/bin/env python3
"""Line and branch coverage of the RTL (rtl/) over the passing tests of `make test`.

dv/run_tests.py builds every bench with Verilator's --coverage-line, which places two kinds of
points: "line" (each statement block: a process body, a case item, an elsif arm) and "branch"
(each arm of an if, the implied else included). Each passing test leaves its data file in
build/test/cov/<build>/<test>.dat. This script:

1. fails unless every test of dv/**/tests.txt that is not a listed known failure left its file
   (missing data is a failure, never a smaller figure);
2. merges every file with verilator_coverage --write;
3. keeps the line and branch points of rtl/ files and drops their instance path and parameter
   set, so that verilator_coverage merges each source point over every instance of both
   configurations and of the unit benches (a point counts as hit when any instance hit it);
4. removes the points of the source regions listed in dv/coverage/exclusions.txt (found by
   their text, not by line number), and fails on an entry whose text is not found once, on an
   entry that covers no point, and on an excluded point that was hit (it is reachable);
5. prints the figures of verilator_coverage --report summary per unit (rtl/<unit>/) and in
   total, writes the annotated sources (build/coverage/annotate, uncovered lines marked) and
   the list of uncovered points (build/coverage/holes.txt);
6. fails when the total line or branch coverage is below the requirements' 90 %.
"""
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
from run_tests import read_tests, build_key  # noqa: E402  (the runner's own test list)

COV = ROOT / "build" / "test" / "cov"
OUT = ROOT / "build" / "coverage"
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
KNOWN = ROOT / "dv" / "known_failures.txt"
TARGET = 90.0
KINDS = ("line", "branch")
RECORD_RE = re.compile(r"C '(.*)' (\d+)$")
SUMMARY_RE = re.compile(r"^\s*(line|branch)\s*:\s*([\d.]+)%\s*\(\s*(\d+)/\s*(\d+)\)\s*$")


def tool(*args):
    res = subprocess.run(["verilator_coverage", *map(str, args)], cwd=ROOT,
                         stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                         check=False)
    if res.returncode != 0:
        sys.exit(f"coverage: verilator_coverage {' '.join(map(str, args[:2]))} failed:\n"
                 f"{res.stdout.strip()}")
    return res.stdout


def fields_of(key):
    return [kv for kv in key.split("\x01") if "\x02" in kv]


def read_points(path):
    """(key fields without the instance path, count) of every rtl/ line and branch point."""
    points = []
    for num, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if line.startswith("#") or not line.strip():
            continue
        m = RECORD_RE.match(line)
        if not m:
            sys.exit(f"coverage: {path}:{num}: unparsed line")
        kvs = fields_of(m.group(1))
        f = dict(kv.split("\x02", 1) for kv in kvs)
        if not f.get("f", "").startswith("rtl/") or f.get("t") not in KINDS:
            continue
        # The instance path goes, and so does the suffix Verilator gives each parameter set of a
        # module in its page name (v_line/arp_devch__Bz7): one point per source position
        kvs = [("page\x02" + kv[5:].split("__")[0]) if kv.startswith("page\x02") else kv
               for kv in kvs if not kv.startswith("h\x02")]
        points.append((kvs, int(m.group(2))))
    return points


def write_points(path, points):
    with path.open("w") as fh:
        fh.write("# SystemC::Coverage-3\n")
        for kvs, count in points:
            fh.write("C '\x01" + "\x01".join(kvs) + f"' {count}\n")


def summary(path):
    figs = {}
    for line in tool("--report", "summary", path).splitlines():
        m = SUMMARY_RE.match(line)
        if m:
            figs[m.group(1)] = (int(m.group(3)), int(m.group(4)))
    if set(figs) != set(KINDS):
        sys.exit(f"coverage: unparsed verilator_coverage summary of {path}")
    return figs


def data_files():
    known = set()
    for line in KNOWN.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            known.add(line.split()[0])
    files, missing = [], []
    for t in read_tests():
        dat = COV / build_key(t) / f"{t['name']}.dat"
        if dat.exists():
            files.append(dat)
        elif t["name"] not in known:
            missing.append(t["name"])
    return files, missing


def read_exclusions():
    entries = []
    for num, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = [f.strip() for f in line.split(" | ")]
        if len(fields) != 5 or not fields[0].startswith("rtl/") or not all(fields):
            sys.exit(f"coverage: {EXCLUSIONS.relative_to(ROOT)}:{num}: unparsed line")
        entries.append({"file": fields[0], "start": fields[1], "end": fields[2],
                        "kinds": None if fields[3] == "*" else set(fields[3].split(",")),
                        "reason": fields[4], "src": num, "n": 0, "lines": None})
    return entries


def locate(e):
    """Source lines of an entry: the one line holding the start text, through the first line
    from there holding the end text ("-": the start line only)."""
    src = ROOT / e["file"]
    lines = src.read_text().splitlines() if src.exists() else []
    starts = [i for i, text in enumerate(lines, 1) if e["start"] in text]
    if len(starts) != 1:
        return f"start text found on {len(starts)} lines of {e['file']} (stale entry)"
    first = starts[0]
    if e["end"] == "-":
        e["lines"] = (first, first)
        return None
    ends = [i for i in range(first, len(lines) + 1) if e["end"] in lines[i - 1]]
    if not ends:
        return f"end text not found after line {first} of {e['file']} (stale entry)"
    e["lines"] = (first, ends[0])
    return None


def apply_exclusions(points, entries):
    errors = []
    for e in entries:
        err = locate(e)
        if err:
            errors.append(f"exclusion line {e['src']}: {err}")
    kept = []
    for kvs, count in points:
        f = dict(kv.split("\x02", 1) for kv in kvs)
        hit = [e for e in entries
               if e["lines"] and e["file"] == f["f"]
               and e["lines"][0] <= int(f["l"]) <= e["lines"][1]
               and (e["kinds"] is None or f["o"] in e["kinds"])]
        if not hit:
            kept.append((kvs, count))
            continue
        for e in hit:
            e["n"] += 1
            if count:
                errors.append(f"exclusion line {e['src']}: {f['f']}:{f['l']} {f['o']} was hit "
                              f"{count} times: reachable, not excludable")
    for e in entries:
        if e["lines"] and e["n"] == 0:
            errors.append(f"exclusion line {e['src']}: no point on {e['file']} lines "
                          f"{e['lines'][0]} to {e['lines'][1]} (stale entry)")
    return kept, errors


def unit_of(kvs):
    f = dict(kv.split("\x02", 1) for kv in kvs)["f"]
    return f.split("/")[1] if f.count("/") >= 2 else "rtl"


def pct(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    if shutil.which("verilator_coverage") is None:
        sys.exit("verilator_coverage not found")
    files, missing = data_files()
    if missing:
        for name in missing:
            print(f"coverage: no coverage data of {name} (failed or not run)")
        sys.exit("coverage: FAILED (missing data)")
    if not files:
        sys.exit("coverage: FAILED (no coverage data)")
    if OUT.exists():
        shutil.rmtree(OUT)
    OUT.mkdir(parents=True)
    merged = OUT / "merged.dat"
    tool("--write", merged, *files)
    # One record per source point: identical keys are summed by the tool's own merge
    write_points(OUT / "rtl_inst.dat", read_points(merged))
    rtl = OUT / "rtl.dat"
    tool("--write", rtl, OUT / "rtl_inst.dat")
    points = read_points(rtl)
    if not points:
        sys.exit("coverage: FAILED (no rtl/ points in the coverage data)")
    entries = read_exclusions()
    kept, errors = apply_exclusions(points, entries)
    final = OUT / "rtl_excl.dat"
    write_points(final, kept)

    units = sorted({unit_of(kvs) for kvs, _ in kept})
    rows = []
    for u in units:
        path = OUT / f"unit_{u}.dat"
        write_points(path, [p for p in kept if unit_of(p[0]) == u])
        rows.append((u, summary(path)))
    total = summary(final)
    lines = [f"RTL coverage over {len(files)} passing tests (verilator_coverage per unit):",
             f"{'unit':10} {'lines hit/points':>22} {'branches hit/points':>24}"]
    for u, figs in rows + [("total", total)]:
        (lh, lt), (bh, bt) = figs["line"], figs["branch"]
        lines.append(f"{u:10} {lh:>8}/{lt:<6} {pct(lh, lt):6.1f} % "
                     f"{bh:>8}/{bt:<6} {pct(bh, bt):6.1f} %")
    n_excl = sum(e["n"] for e in entries)
    lines.append(f"excluded: {n_excl} points in {len(entries)} entries "
                 f"({EXCLUSIONS.relative_to(ROOT)})")
    holes = sorted((dict(kv.split("\x02", 1) for kv in kvs) for kvs, c in kept if c == 0),
                   key=lambda f: (f["f"], int(f["l"]), f["t"], f["o"]))
    (OUT / "holes.txt").write_text(
        "".join(f"{f['f']}:{f['l']} {f['t']} {f['o']} (point {f.get('n', '?')})\n"
                for f in holes))
    tool("--annotate", OUT / "annotate", "--annotate-min", "1", final)
    text = "\n".join(lines)
    (OUT / "summary.txt").write_text(text + "\n")
    print(text)
    print(f"uncovered points: build/coverage/holes.txt, annotated sources: build/coverage/annotate")
    for k in KINDS:
        hit, tot = total[k]
        if pct(hit, tot) < TARGET:
            errors.append(f"{k} coverage {pct(hit, tot):.1f} % is below {TARGET:.0f} %")
    for e in errors:
        print(f"coverage: {e}")
    print("coverage check: " + ("FAILED" if errors else "passed"))
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
