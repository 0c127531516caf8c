#!/usr/bin/env python3
"""Summary and check of one make pnr run.

Usage: pnr_report.py <build/pnr_<config>> <design name>

Reads the flow's reports of the routed design and the ones that syn/sta_final.tcl writes beside
them. Prints the cell count and area after synthesis and after layout, the utilization, the
routed nets, the router's DRC violations, and per corner (WC slow, BC fast) and check (setup,
hold; recovery and removal included) the worst slack (WNS), the sum of negative slacks (TNS) and
the failing endpoint count per clock group. Exits non-zero on an unrouted net, on a DRC
violation, on negative slack at either corner, on an unconstrained endpoint that no pattern of
the constraints names, on any other constraint-check finding, on a missing report and on a line
it cannot parse.

Clock groups: aon_clk, apb_clk, and per clock source (ref_clk, pll_clk_<p>) the source itself
(its mux enable chains) and the output clocks generated from it (mux outputs, divider outputs
and output ports of every generator).
"""
import fnmatch
import json
import pathlib
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")

# Flops whose clock pin sees every source's clocks: those of a clock generator (mux and divider
# outputs) and the reset release synchronizers on a divider output.
MULTI_CLOCK_OK = re.compile(r"\.g_clk\[\d+\]\.u_clk_gen\.|\.u_rst_ctrl\.g_rst\[\d+\]\.u_rst_sync\.")


def fail(msg):
    print(f"pnr_report: {msg}")
    sys.exit(1)


def read_text(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text()


def read_lines(path):
    return [ln.rstrip("\n") for ln in read_text(path).splitlines() if ln.strip()]


def parse_stat(path):
    """Cell count and chip area of the top module in Yosys' stat output."""
    text = read_text(path)
    cells = re.findall(r"^\s*(\d+)\s+[\d.eE+-]+\s+cells\s*$", text, re.M)
    if not cells:
        cells = re.findall(r"^\s*Number of cells:\s+(\d+)\s*$", text, re.M)
    area = re.findall(r"^\s*Chip area for (?:top )?module '\\?[^']*':\s+([\d.]+)\s*$", text, re.M)
    if not cells or not area:
        fail(f"no cell count or area in {path}")
    return int(cells[-1]), float(area[-1])


def group_of(clock):
    if clock in ("aon_clk", "apb_clk"):
        return clock
    m = re.fullmatch(r"gclk\d+_(mux|div|out)_(ref_clk|pll_clk_\d+)", clock)
    if m:
        return f"{m.group(2)} output clocks"
    if re.fullmatch(r"ref_clk|pll_clk_\d+", clock):
        return clock
    return None


def parse_area(path):
    """Instance count, standard-cell area and core area of the routed design (sta_final.tcl)."""
    vals = {}
    for ln in read_lines(path):
        m = re.fullmatch(r"(instances|physical|area|core_area) ([\d.]+)", ln)
        if not m:
            fail(f"unparsed line in {path.name}: {ln}")
        vals[m.group(1)] = float(m.group(2))
    for key in ("instances", "physical", "area", "core_area"):
        if key not in vals:
            fail(f"no {key} in {path.name}")
    if vals["core_area"] <= 0:
        fail(f"core area {vals['core_area']} in {path.name}")
    return vals


def parse_route(path):
    """Signal nets, nets of two or more pins and the unrouted ones (sta_final.tcl)."""
    nets = multi = unrouted = routed_flag = None
    names = []
    for ln in read_lines(path):
        m = re.fullmatch(r"nets (\d+) multipin (\d+) unrouted (\d+)", ln)
        if m:
            nets, multi, unrouted = (int(x) for x in m.groups())
            continue
        m = re.fullmatch(r"design_is_routed ([01])", ln)
        if m:
            routed_flag = int(m.group(1))
            continue
        m = re.fullmatch(r"unrouted (\S+)", ln)
        if m:
            names.append(m.group(1))
            continue
        fail(f"unparsed line in {path.name}: {ln}")
    if nets is None or routed_flag is None:
        fail(f"no net count or routed flag in {path.name}")
    return nets, multi, unrouted, routed_flag, names


def parse_drc(rdir, ldir):
    """Router DRC violations: the detailed router's report (every entry is a violation) and the
    violation count of its last iteration in the log; both must be present."""
    text = read_text(rdir / "5_route_drc.rpt")
    entries = len(re.findall(r"^\s*violation type:", text, re.M))
    other = [ln for ln in text.splitlines() if ln.strip()]
    log = read_text(ldir / "5_2_route.log")
    counts = re.findall(r"Number of violations = (\d+)\.?\s*$", log, re.M)
    if not counts:
        fail("no violation count in the detailed router's log 5_2_route.log")
    metric = None
    jpath = ldir / "5_2_route.json"
    if jpath.is_file():
        data = json.loads(jpath.read_text())
        metric = data.get("detailedroute__route__drc_errors")
    return entries, len(other), int(counts[-1]), metric


def parse_check_setup(path):
    """The timer's constraint checks: a warning line with a count, then one indented line per
    object. Several clocks on a register clock pin are expected on the flops named above;
    unconstrained endpoints are returned for the named patterns; any other finding is listed."""
    unconstrained, multi_clock, other = [], 0, []
    kind = None
    for ln in read_text(path).splitlines():
        if not ln.strip():
            continue
        m = re.fullmatch(r"Warning: There (?:are|is) (\d+) (.+?)\.", ln.strip())
        if m:
            kind = m.group(2)
            if kind == "register/latch pins with multiple clocks":
                multi_clock = int(m.group(1))
            elif kind not in ("unconstrained endpoints", "unconstrained endpoint"):
                other.append(ln.strip())
            continue
        m = re.fullmatch(r"  (\S+)", ln)
        if not m or kind is None:
            fail(f"unparsed line in {path.name}: {ln}")
        if kind.startswith("unconstrained endpoint"):
            unconstrained.append(m.group(1))
        elif kind == "register/latch pins with multiple clocks" and not MULTI_CLOCK_OK.search(
                m.group(1)):
            other.append(f"several clocks outside an output clock domain: {m.group(1)}")
    return unconstrained, multi_clock, other


def main():
    if len(sys.argv) != 3:
        fail("usage: pnr_report.py <pnr build folder> <design name>")
    base = pathlib.Path(sys.argv[1])
    design = sys.argv[2]
    rdir = base / "reports" / "asap7" / design / "base"
    ldir = base / "logs" / "asap7" / design / "base"
    read_lines(rdir / "pnr_done.txt")
    syn_cells, syn_area = parse_stat(rdir / "synth_stat.txt")
    area = parse_area(rdir / "pnr_area.txt")

    periods = {}
    for ln in read_lines(rdir / "pnr_clocks.txt"):
        m = re.fullmatch(r"clock (\S+) ([\d.]+)", ln)
        if not m:
            fail(f"unparsed line in pnr_clocks.txt: {ln}")
        if group_of(m.group(1)) is None:
            fail(f"clock {m.group(1)} belongs to no clock group")
        periods[m.group(1)] = float(m.group(2))

    # groups[(check, corner)][group] = {wns, tns, nvio, clocks, worst}
    groups = {(c, k): {} for c in CHECKS for k in CORNERS}
    for ln in read_lines(rdir / "pnr_timing.txt"):
        m = re.fullmatch(r"(setup|hold) (\S+) (\S+) (-?[\d.]+) (-?[\d.]+) (\d+)", ln)
        if not m:
            fail(f"unparsed line in pnr_timing.txt: {ln}")
        check, corner, clk = m.group(1), m.group(2), m.group(3)
        wns, tns, nvio = float(m.group(4)), float(m.group(5)), int(m.group(6))
        grp = group_of(clk)
        if corner not in CORNERS or grp is None or clk not in periods:
            fail(f"timing line for an unknown corner or clock: {ln}")
        g = groups[(check, corner)].setdefault(
            grp, {"wns": wns, "tns": 0.0, "nvio": 0, "clocks": 0, "worst": clk})
        if wns < g["wns"]:
            g["wns"], g["worst"] = wns, clk
        g["tns"] += tns
        g["nvio"] += nvio
        g["clocks"] += 1
    for key, grp in groups.items():
        for need in ("aon_clk", "apb_clk"):
            if need not in grp:
                fail(f"no {key[0]} timing of {need} at corner {key[1]}")

    nets, multi, unrouted, routed_flag, unrouted_names = parse_route(rdir / "pnr_route.txt")
    drc_entries, drc_lines, drc_log, drc_metric = parse_drc(rdir, ldir)

    waivers = []
    for ln in read_lines(rdir / "pnr_waived.txt"):
        m = re.fullmatch(r"waived (\S+) (\S.*)", ln)
        if not m:
            fail(f"unparsed line in pnr_waived.txt: {ln}")
        waivers.append((m.group(1), m.group(2)))
    unconstrained, multi_clock, other = parse_check_setup(rdir / "pnr_check_setup.txt")

    bad = []
    util = 100.0 * area["area"] / area["core_area"]
    print(f"{design}: after synthesis {syn_cells} cells, {syn_area:.1f} um^2; routed "
          f"{int(area['instances'])} cells (and {int(area['physical'])} tap and filler cells), "
          f"{area['area']:.1f} um^2, core {area['core_area']:.1f} um^2, utilization {util:.1f} %")
    print(f"nets: {nets} signal nets, {multi} with two or more pins, {unrouted} without routing "
          f"(flow check: {'routed' if routed_flag else 'NOT routed'})")
    for n in unrouted_names:
        print(f"  unrouted: {n}")
    if unrouted or not routed_flag:
        bad.append("unrouted nets")
    metric = "" if drc_metric is None else f", flow metric {drc_metric}"
    print(f"router DRC violations: {drc_log} (last iteration of the detailed router), "
          f"{drc_entries} in its report{metric}")
    if drc_log or drc_entries or drc_lines or (drc_metric not in (None, 0)):
        bad.append("DRC violations")

    print("timing, propagated clocks, extracted parasitics, WNS and TNS in ps:")
    print(f"{'check':<6} {'corner':<6} {'clock group':<26} {'clocks':>6} {'WNS':>9} {'TNS':>11} "
          f"{'failing':>8}  worst clock")
    for check in CHECKS:
        for corner in CORNERS:
            for grp in sorted(groups[(check, corner)]):
                g = groups[(check, corner)][grp]
                print(f"{check:<6} {corner:<6} {grp:<26} {g['clocks']:>6} {g['wns']:>9.1f} "
                      f"{g['tns']:>11.1f} {g['nvio']:>8}  {g['worst']}")
                if g["wns"] < 0:
                    bad.append(f"negative {check} slack at {corner} in {grp}")

    named, unnamed = {}, []
    for pin in unconstrained:
        hit = next((w for w in waivers if fnmatch.fnmatchcase(pin, w[0])), None)
        if hit:
            named.setdefault(hit, []).append(pin)
        else:
            unnamed.append(pin)
    print(f"unconstrained endpoints: {len(unconstrained)} ({len(unnamed)} not named by the "
          "constraints)")
    for (pattern, reason), pins in named.items():
        print(f"  {len(pins):>5} {pattern}: {reason}")
    for pin in unnamed[:50]:
        print(f"  not named: {pin}")
    if unnamed:
        bad.append("unnamed unconstrained endpoints")
    print(f"register clock pins with several clocks: {multi_clock} (the per-source clocks of "
          "the output clock domains, one source at a time)")
    for ln in other:
        print(f"  constraint check: {ln}")
    if other:
        bad.append("constraint checks")

    if bad:
        print("pnr_report: FAILED: " + "; ".join(dict.fromkeys(bad)))
        sys.exit(1)
    print("pnr_report: every net routed, no DRC violation, no negative setup or hold slack at "
          "either corner, every unconstrained endpoint named")


if __name__ == "__main__":
    main()
