#!/usr/bin/env python3
"""Summary and check of the reports of make synth, make pnr and make synth-units.

  flow_report.py synth <build/synth_<config>> <design>
  flow_report.py pnr   <build/pnr_<config>> <design>
  flow_report.py pnr   <build/pnr_units/<unit>> <unit> --unit
  flow_report.py units <build/units_<config>> <design>

synth: cells and area of the flow's synthesis (synth_stat.txt), and the slow-corner setup timing
  that syn/sta_synth.tcl writes beside it (sta_*.txt).
pnr: the same cells and area, the routed design's cells, area, utilization, nets and the
  detailed router's DRC violations, and WNS and TNS per corner (WC slow, BC fast), check (setup,
  hold; recovery and removal included) and clock group, from syn/sta_final.tcl (pnr_*.txt) and
  the flow's route report and log.
pnr --unit: the same checks on one unit of the unit-by-unit layout (syn/pnr_units.py): the unit's
  own clocks (every clock of the constraints must have setup and hold timing at both corners),
  and several clocks accepted on any register of the clock generator unit (arp_clk_gen, whose
  flops after the mux are each source's), on no other unit's.
synth and pnr also read the clock crossings (sta_crossings.txt, pnr_crossings.txt; see
  syn/sta_crossings.tcl) and the exceptions that can cut a path (sta_exceptions.txt,
  pnr_exceptions.txt): every crossing setup path must be bounded by a maximum delay, no crossing
  hold path may remain (false path on hold), no crossing slack may be negative, and no exception
  but a false path on hold may exist; the whole block must have crossing paths between apb_clk
  and aon_clk both ways.
units: cells and area per rtl/ folder of a hierarchical run of the flow's synthesis.
Clock groups: aon_clk, apb_clk and each clock source (ref_clk, pll_clk_<p>), which also times the
output clock logic it reaches through the generators. Exits non-zero on negative slack, an
unconstrained endpoint that no pattern of the constraints names, a crossing not bounded as
above, any other finding of the timer's
constraint checks (several clocks are accepted only on the flops of a clock generator and of the
reset release synchronizers, whose per-source clocks are exclusive), an unrouted net, a router
DRC violation, a missing report and a line it cannot parse.
"""
import fnmatch
import json
import pathlib
import re
import sys

MULTI_CLOCK_OK = re.compile(r"\.g_clk\[\d+\]\.u_clk_gen\.|\.u_rst_ctrl\.g_rst\[\d+\]\.u_rst_sync\.")
ROOT = pathlib.Path(__file__).resolve().parent.parent
# Crossings the whole block always has (the APB slave's FIFOs): a report without paths on them
# means that the crossing search or the constraints failed
BLOCK_CROSSINGS = (("apb_clk", "aon_clk"), ("aon_clk", "apb_clk"))


def fail(msg):
    sys.exit(f"flow_report: {msg}")


def lines(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return [ln for ln in path.read_text().splitlines() if ln.strip()]


def fields(path, pattern):
    """Every line of path matched by pattern (a line it does not match fails)."""
    out = []
    for ln in lines(path):
        m = re.fullmatch(pattern, ln)
        if not m:
            fail(f"unparsed line in {path.name}: {ln}")
        out.append(m.groups())
    return out


def synth_cells(rdir):
    """Cell count and area of the top module in the flow's synthesis statistics."""
    text = "\n".join(lines(rdir / "synth_stat.txt"))
    cells = re.findall(r"^\s*(\d+)\s+[\d.eE+-]+\s+cells\s*$", text, re.M)
    area = re.findall(r"^\s*Chip area for (?:top )?module '\\?[^']*':\s+([\d.]+)\s*$", text, re.M)
    if not cells or not area:
        fail("no cell count or area in synth_stat.txt")
    return int(cells[-1]), float(area[-1])


def group_of(clock):
    if re.fullmatch(r"aon_clk|apb_clk|ref_clk|pll_clk_\d+|tgt_clk_\d+|mon_clk", clock):
        return clock
    fail(f"clock {clock} belongs to no clock group")


def timing(rdir, prefix, pattern):
    """{(check, corner): {group: [wns, tns, failing, clocks, worst clock]}}"""
    clocks = {c for c, _ in fields(rdir / f"{prefix}_clocks.txt", r"clock (\S+) ([\d.]+)")}
    groups = {}
    for check, corner, clk, wns, tns, nvio in fields(rdir / f"{prefix}_{pattern[0]}.txt",
                                                     pattern[1]):
        if clk not in clocks:
            fail(f"timing line for an unknown clock {clk}")
        g = groups.setdefault((check, corner or "WC"), {}).setdefault(
            group_of(clk), [float(wns), 0.0, 0, 0, clk])
        if float(wns) < g[0]:
            g[0], g[4] = float(wns), clk
        g[1] += float(tns)
        g[2] += int(nvio)
        g[3] += 1
    return groups


def constraint_checks(rdir, prefix, multi_ok=MULTI_CLOCK_OK):
    """Unconstrained endpoints against the constraints' named patterns, and any other finding of
    the timer's check_setup (a count line, then one indented line per object)."""
    waivers = fields(rdir / f"{prefix}_waived.txt", r"waived (\S+) (\S.*)")
    unconstrained, multi, bad, kind = [], 0, [], None
    for ln in lines(rdir / f"{prefix}_check_setup.txt"):
        m = re.fullmatch(r"Warning: There (?:are|is) (\d+) (.+?)\.", ln.strip())
        if m:
            kind = m.group(2)
            if kind == "register/latch pins with multiple clocks":
                multi = int(m.group(1))
            elif not kind.startswith("unconstrained endpoint"):
                bad.append(f"constraint check: {ln.strip()}")
            continue
        m = re.fullmatch(r"  (\S+)", ln)
        if not m or kind is None:
            fail(f"unparsed line in {prefix}_check_setup.txt: {ln}")
        if kind.startswith("unconstrained endpoint"):
            unconstrained.append(m.group(1))
        elif kind.endswith("multiple clocks") and not multi_ok.search(m.group(1)):
            bad.append(f"several clocks outside an output clock domain: {m.group(1)}")
    named = {}
    for pin in unconstrained:
        hit = next((w for w in waivers if fnmatch.fnmatchcase(pin, w[0])), None)
        named.setdefault(hit, []).append(pin)
    print(f"unconstrained endpoints: {len(unconstrained)} "
          f"({len(named.get(None, []))} not named by the constraints)")
    for hit, pins in named.items():
        if hit:
            print(f"  {len(pins):>5} {hit[0]}: {hit[1]}")
    bad += [f"unconstrained endpoint not named: {pin}" for pin in named.get(None, [])[:50]]
    print(f"register clock pins with several clocks: {multi} (the per-source clocks of the "
          "output clock domains, one source at a time)")
    return bad


def family(clock):
    """Clock family: the reset controller's target clocks are one, every other clock its own."""
    return "tgt_clk" if re.fullmatch(r"tgt_clk_\d+", clock) else clock


def crossings(rdir, prefix, corners, checks, need=()):
    """Clock crossings (syn/sta_crossings.tcl): a line for every ordered pair of clocks of two
    families, corner and check; every setup path bounded by a maximum delay, no hold path (false
    path on hold), no negative slack; the pairs of need must have crossing paths. And the
    exceptions that can cut a path: false paths on hold only."""
    clocks = [c for c, _ in fields(rdir / f"{prefix}_clocks.txt", r"clock (\S+) ([\d.]+)")]
    want = {(chk, cor, a, b) for chk in checks for cor in corners for a in clocks for b in clocks
            if family(a) != family(b)}
    seen, bad, worst = {}, [], {}
    for chk, cor, a, b, n, wns, other in fields(
            rdir / f"{prefix}_crossings.txt",
            r"crossing (setup|hold) (\S+) (\S+) (\S+) (\d+) (-?[\d.]+|none) (\d+)"):
        key = (chk, cor, a, b)
        if key not in want or key in seen:
            fail(f"unexpected or repeated crossing line in {prefix}_crossings.txt: {' '.join(key)}")
        if (wns == "none") != (int(n) == 0):
            fail(f"inconsistent crossing line in {prefix}_crossings.txt: {' '.join(key)}")
        seen[key] = (int(n), None if wns == "none" else float(wns), int(other))
    if set(seen) != want:
        fail(f"{prefix}_crossings.txt lacks {len(want - set(seen))} clock pair line(s)")
    for (chk, cor, a, b), (n, wns, other) in sorted(seen.items()):
        if chk == "hold" and n:
            bad.append(f"crossing hold paths: {n} from {a} to {b} at {cor} (no false path on hold)")
        if chk == "setup" and other:
            bad.append(f"crossing paths without a maximum delay: {other} from {a} to {b} at {cor}")
        if wns is not None and wns < 0:
            bad.append(f"negative crossing slack: {chk} {a} to {b} at {cor}")
        if chk == "setup" and n:
            w = worst.setdefault(cor, [0, 0, None])
            w[0] += 1
            w[1] += n
            if w[2] is None or wns < w[2][0]:
                w[2] = (wns, a, b)
    for a, b in need:
        for cor in corners:
            if a in clocks and b in clocks and not seen[("setup", cor, a, b)][0]:
                bad.append(f"no crossing path from {a} to {b} at {cor} (expected)")
    pairs = len({(a, b) for _, _, a, b in want})
    print(f"clock crossings: {pairs} ordered clock pairs of two families"
          + ("" if pairs else " (one clock family)"))
    for cor in corners if pairs else ():
        w = worst.get(cor)
        if w:
            unb = sum(v[2] for k, v in seen.items() if k[0] == "setup" and k[1] == cor)
            print(f"  {cor}: setup {w[1]} crossing endpoint paths in {w[0]} pairs, {unb} without "
                  f"a maximum delay; worst slack {w[2][0]:.1f} ps ({w[2][1]} to {w[2][2]})")
        else:
            print(f"  {cor}: no crossing path")
        if "hold" in checks:
            h = sum(v[0] for k, v in seen.items() if k[0] == "hold" and k[1] == cor)
            print(f"  {cor}: crossing hold paths {h} (false path on hold)")
    for cmd, opts in fields(rdir / f"{prefix}_exceptions.txt", r"exception (\S+)((?: -\S+)*)"):
        o = opts.split()
        if cmd != "set_false_path" or "-hold" not in o or "-setup" in o:
            bad.append(f"exception that can cut a setup path: {cmd}{opts}")
    return bad


def print_timing(groups):
    bad = []
    print(f"{'check':<6} {'corner':<6} {'clock group':<12} {'clocks':>6} {'WNS ps':>9} "
          f"{'TNS ps':>10} {'failing':>8}  worst clock")
    for (check, corner), grp in sorted(groups.items(), key=lambda kv: (kv[0][0] != "setup",
                                                                        kv[0][1] != "WC")):
        for name, (wns, tns, nvio, nclk, worst) in sorted(grp.items()):
            print(f"{check:<6} {corner:<6} {name:<12} {nclk:>6} {wns:>9.1f} {tns:>10.1f} "
                  f"{nvio:>8}  {worst}")
            if wns < 0:
                bad.append(f"negative {check} slack at {corner} in {name}")
    return bad


def synth(base, design):
    rdir = base / "reports" / "asap7" / design / "base"
    lines(rdir / "sta_done.txt")
    cells, area = synth_cells(rdir)
    print(f"{design}: {cells} cells, area {area:.1f} um^2 (ASAP7, before placement)")
    groups = timing(rdir, "sta", ("setup", r"(setup)()\s?(\S+) (-?[\d.]+) (-?[\d.]+) (\d+)"))
    if not groups:
        fail("no timed path in sta_setup.txt")
    return (print_timing(groups) + crossings(rdir, "sta", ("WC",), ("setup",), BLOCK_CROSSINGS) +
            constraint_checks(rdir, "sta"))


def pnr(base, design, unit=False):
    rdir = base / "reports" / "asap7" / design / "base"
    ldir = base / "logs" / "asap7" / design / "base"
    lines(rdir / "pnr_done.txt")
    bad = []
    cells, area = synth_cells(rdir)
    vals = {k: float(v) for k, v in fields(rdir / "pnr_area.txt",
                                           r"(instances|physical|area|core_area) ([\d.]+)")}
    if set(vals) != {"instances", "physical", "area", "core_area"} or vals["core_area"] <= 0:
        fail("incomplete pnr_area.txt")
    print(f"{design}: after synthesis {cells} cells, {area:.1f} um^2; routed "
          f"{int(vals['instances'])} cells (and {int(vals['physical'])} tap, end cap and filler "
          f"cells), "
          f"{vals['area']:.1f} um^2, core {vals['core_area']:.1f} um^2, utilization "
          f"{100.0 * vals['area'] / vals['core_area']:.1f} %")

    route = lines(rdir / "pnr_route.txt")
    m = re.fullmatch(r"nets (\d+) multipin (\d+) unrouted (\d+)", route[0])
    f = re.fullmatch(r"design_is_routed ([01])", route[1]) if len(route) > 1 else None
    names = [re.fullmatch(r"unrouted (\S+)", ln) for ln in route[2:]]
    if not m or not f or not all(names):
        fail("unparsed pnr_route.txt")
    print(f"nets: {m[1]} signal nets, {m[2]} with two or more pins, {m[3]} without routing "
          f"(flow check: {'routed' if f[1] == '1' else 'NOT routed'})")
    if int(m[3]) or f[1] != "1":
        bad += ["unrouted nets"] + [f"unrouted: {n[1]}" for n in names]

    # Router DRC: the detailed router's report (every entry a violation) and the count of its
    # last iteration in its log; both must be there
    report = lines(rdir / "5_route_drc.rpt")
    counts = re.findall(r"Number of violations = (\d+)\.?\s*$",
                        "\n".join(lines(ldir / "5_2_route.log")), re.M)
    if not counts:
        fail("no violation count in the detailed router's log 5_2_route.log")
    metric = None
    if (ldir / "5_2_route.json").is_file():
        metric = json.loads((ldir / "5_2_route.json").read_text()).get(
            "detailedroute__route__drc_errors")
    print(f"router DRC violations: {counts[-1]} (last iteration of the detailed router), "
          f"{len(report)} report lines" + ("" if metric is None else f", flow metric {metric}"))
    if int(counts[-1]) or report or metric not in (None, 0):
        bad.append("router DRC violations")

    print("timing, propagated clocks, extracted parasitics:")
    groups = timing(rdir, "pnr", ("timing", r"(setup|hold) (WC|BC) (\S+) (-?[\d.]+) "
                                            r"(-?[\d.]+) (\d+)"))
    multi_ok = MULTI_CLOCK_OK
    needed = ("aon_clk", "apb_clk")
    if unit:
        needed = [c for c, _ in fields(rdir / "pnr_clocks.txt", r"clock (\S+) ([\d.]+)")]
        module = re.search(r"^export UNIT_MODULE\s*=\s*(\S+)\s*$",
                           "\n".join(lines(base / "unit.mk")), re.M)
        if not module:
            fail("no UNIT_MODULE in unit.mk")
        multi_ok = re.compile(r".") if module[1] == "arp_clk_gen" else re.compile(r"(?!)")
    for key in ((c, k) for c in ("setup", "hold") for k in ("WC", "BC")):
        for need in needed:
            if group_of(need) not in groups.get(key, {}):
                fail(f"no {key[0]} timing of {need} at corner {key[1]}")
    return (bad + print_timing(groups) +
            crossings(rdir, "pnr", ("WC", "BC"), ("setup", "hold"),
                      () if unit else BLOCK_CROSSINGS) +
            constraint_checks(rdir, "pnr", multi_ok))


def units(base, design):
    """Cells and area per unit from a synthesis that kept every module instance (each module
    named <module>$<instance path>, with its own cells): the rtl/ folder of the module, a module
    of rtl/common counted in the folder of the nearest enclosing module of another folder."""
    text = "\n".join(lines(base / "reports" / "asap7" / design / "base" / "synth_stat.txt"))
    folder = {p.stem: p.parent.name for p in (ROOT / "rtl").rglob("*.sv")}
    mods = {}  # instance path: (folder, cells, area)
    for name, body in re.findall(r"^=== (\S+) ===\n(.*?)(?=^=== )", text + "\n=== ", re.M | re.S):
        if name == "design":
            continue
        mod, _, path = name.partition("$")
        if name != design and not path:
            fail(f"module {name} is not one instance (no instance path)")
        c = re.search(r"^\s*(\d+)\s+([\d.eE+-]+)\s+cells\s*$", body, re.M)
        a = re.search(r"^\s*Chip area for (?:top )?module '\\?[^']*':\s+([\d.]+)\s*$", body,
                      re.M)
        if not a or (not c and float(a[1]) != 0.0):
            fail(f"no cell count or area of module {name}")
        if mod not in folder:
            fail(f"module {mod} is in no rtl/ folder")
        mods[path or design] = (folder[mod], int(c[1]) if c else 0, float(a[1]))
    total = re.search(rf"^\s*(\d+)\s+\S+\s+{re.escape(design)}\s*$", text, re.M)
    if not total or int(total[1]) != sum(m[1] for m in mods.values()):
        fail("the modules' cells do not add up to the design's total")
    rows = {}
    for path, (unit, cells, area) in mods.items():
        up = path
        while unit == "common":
            up = up.rpartition(".")[0]
            if not up:
                fail(f"common cell {path} has no enclosing unit")
            unit = mods[up][0] if up in mods else "common"
        r = rows.setdefault(unit, [0, 0.0])
        r[0] += cells
        r[1] += area
    cells_all, area_all = sum(r[0] for r in rows.values()), sum(r[1] for r in rows.values())
    print(f"{design}: cells and area per unit, hierarchical synthesis (every module kept; "
          f"{len(mods)} module instances)")
    print(f"{'unit':<10} {'cells':>8} {'area um^2':>10} {'share':>6}")
    for unit, (cells, area) in sorted(rows.items(), key=lambda kv: -kv[1][0]):
        print(f"{unit:<10} {cells:>8} {area:>10.1f} {100.0 * cells / cells_all:>5.1f}%")
    print(f"{'total':<10} {cells_all:>8} {area_all:>10.1f}")
    return []


def main():
    unit = sys.argv[4:] == ["--unit"]
    if (len(sys.argv) != 4 + unit or sys.argv[1] not in ("synth", "pnr", "units") or
            (unit and sys.argv[1] != "pnr")):
        fail("usage: flow_report.py synth|pnr|units <build folder> <design> (pnr: [--unit])")
    mode, base, design = sys.argv[1], pathlib.Path(sys.argv[2]), sys.argv[3]
    if unit:
        bad = pnr(base, design, unit=True)
    else:
        bad = {"synth": synth, "pnr": pnr, "units": units}[mode](base, design)
    for b in bad:
        print(f"  {b}")
    if bad:
        fail(f"{mode} FAILED: " + "; ".join(dict.fromkeys(b.split(":")[0] for b in bad)))
    print(f"flow_report: {mode} passed" + {
        "synth": ": no negative setup slack, every clock crossing under a maximum delay, every "
                 "unconstrained endpoint named",
        "pnr": ": every net routed, no router DRC violation, no negative setup or hold slack at "
               "either corner, every clock crossing under a maximum delay and no crossing hold "
               "path, every unconstrained endpoint named", "units": ""}[mode])


if __name__ == "__main__":
    main()
