#!/usr/bin/env python3
"""Check the top-level functional coverage that the requirements name as the proof of the power
modes: on each configuration, every domain makes each of the twelve mode pairs, and a deny is
seen at every chain position (each device slot and a bridge slot) in both distributor modes.

Merges the coverage data files of the passing tests of each configuration's top-level build
(build/test/cov/<build>/*.dat, written by dv/run_tests.py) with verilator_coverage, reads the
covergroup bins of the merged file and fails naming every hole. Missing data fails.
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


def check(cfg, key):
    files = sorted((COV / key).glob("*.dat"))
    if not files:
        return [f"{cfg}: no coverage data (no passing top-level test wrote {COV / key}/*.dat)"]
    merged = COV / f"{key}.merged.dat"
    res = subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, files)],
                         stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                         check=False)
    if res.returncode != 0 or not merged.exists():
        return [f"{cfg}: verilator_coverage merge failed: {res.stdout.strip()}"]
    bins = read_bins(merged)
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


def main():
    if shutil.which("verilator_coverage") is None:
        sys.exit("verilator_coverage not found")
    holes = []
    for cfg, key in CONFIGS.items():
        holes += check(cfg, key)
    for h in holes:
        print(f"COVERAGE HOLE {h}")
    print("coverage check: " + ("FAILED" if holes else "passed"))
    return 1 if holes else 0


if __name__ == "__main__":
    sys.exit(main())
