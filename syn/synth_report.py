#!/usr/bin/env python3
"""Summary and check of one make synth run.

Usage: synth_report.py <build/synth_<config>> <design name>

Reads the flow's synthesis statistics (reports/.../synth_stat.txt) and the timing reports that
syn/sta_synth.tcl writes beside it. Prints the cell count, the area, the worst setup slack and
the negative-slack sum per clock group, and the unconstrained endpoints. Exits non-zero on
negative slack, on an unconstrained endpoint that no pattern of the constraints names, on a
missing report and on a line it cannot parse.

Clock groups: aon_clk, apb_clk, and per clock source (ref_clk, pll_clk_<p>) the source itself
(its mux enable chains) and the output clocks generated from it (mux outputs, divider outputs
and output ports of every generator).
"""
import fnmatch
import pathlib
import re
import sys


# Flops whose clock pin sees every source's clocks: those of a clock generator (mux and divider
# outputs) and the reset release synchronizers on a divider output.
MULTI_CLOCK_OK = re.compile(r"\.g_clk\[\d+\]\.u_clk_gen\.|\.u_rst_ctrl\.g_rst\[\d+\]\.u_rst_sync\.")


def fail(msg):
    print(f"synth_report: {msg}")
    sys.exit(1)


def read_lines(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return [ln.rstrip("\n") for ln in path.read_text().splitlines() if ln.strip()]


def parse_stat(path):
    """Cell count and chip area of the top module in Yosys' stat output."""
    text = path.read_text() if path.is_file() else fail(f"missing report {path}")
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


def main():
    if len(sys.argv) != 3:
        fail("usage: synth_report.py <synth build folder> <design name>")
    base = pathlib.Path(sys.argv[1])
    design = sys.argv[2]
    rdir = base / "reports" / "asap7" / design / "base"
    read_lines(rdir / "sta_done.txt")
    cells, area = parse_stat(rdir / "synth_stat.txt")

    periods = {}
    for ln in read_lines(rdir / "sta_clocks.txt"):
        m = re.fullmatch(r"clock (\S+) ([\d.]+)", ln)
        if not m:
            fail(f"unparsed line in sta_clocks.txt: {ln}")
        if group_of(m.group(1)) is None:
            fail(f"clock {m.group(1)} belongs to no clock group")
        periods[m.group(1)] = float(m.group(2))

    groups = {}
    for ln in read_lines(rdir / "sta_setup.txt"):
        m = re.fullmatch(r"setup (\S+) (-?[\d.]+) (-?[\d.]+) (\d+)", ln)
        if not m:
            fail(f"unparsed line in sta_setup.txt: {ln}")
        clk, wns, tns, nvio = m.group(1), float(m.group(2)), float(m.group(3)), int(m.group(4))
        grp = group_of(clk)
        if grp is None or clk not in periods:
            fail(f"setup line for an unknown clock: {ln}")
        g = groups.setdefault(grp, {"wns": wns, "tns": 0.0, "nvio": 0, "clocks": 0,
                                    "worst": clk})
        if wns < g["wns"]:
            g["wns"], g["worst"] = wns, clk
        g["tns"] += tns
        g["nvio"] += nvio
        g["clocks"] += 1

    waivers = []
    for ln in read_lines(rdir / "sta_waived.txt"):
        m = re.fullmatch(r"waived (\S+) (\S.*)", ln)
        if not m:
            fail(f"unparsed line in sta_waived.txt: {ln}")
        waivers.append((m.group(1), m.group(2)))

    # The timer's constraint checks: a warning line with a count, then one indented line per
    # object. Several clocks on a register clock pin are expected (the physically exclusive
    # per-source clocks of an output clock domain); unconstrained endpoints are checked against
    # the named patterns; any other finding fails.
    unconstrained, multi_clock, other = [], 0, []
    path = rdir / "sta_check_setup.txt"
    if not path.is_file():
        fail(f"missing report {path}")
    kind = None
    for ln in path.read_text().splitlines():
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
            fail(f"unparsed line in sta_check_setup.txt: {ln}")
        if kind.startswith("unconstrained endpoint"):
            unconstrained.append(m.group(1))
        elif kind == "register/latch pins with multiple clocks" and not MULTI_CLOCK_OK.search(
                m.group(1)):
            other.append(f"several clocks outside an output clock domain: {m.group(1)}")

    print(f"{design}: {cells} cells, area {area:.1f} um^2 (ASAP7, before placement)")
    print(f"{'clock group':<26} {'clocks':>6} {'WNS ps':>9} {'TNS ps':>10} {'failing':>8}  "
          "worst clock")
    bad = False
    for grp in sorted(groups):
        g = groups[grp]
        print(f"{grp:<26} {g['clocks']:>6} {g['wns']:>9.1f} {g['tns']:>10.1f} {g['nvio']:>8}  "
              f"{g['worst']}")
        if g["wns"] < 0:
            bad = True
    if not groups:
        fail("no timed path in sta_setup.txt")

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
        bad = True
    print(f"register clock pins with several clocks: {multi_clock} (the per-source clocks of "
          "the output clock domains, one source at a time)")
    for ln in other:
        print(f"  constraint check: {ln}")
        bad = True
    if bad:
        print("synth_report: FAILED (negative slack, an unnamed unconstrained endpoint or a "
              "constraint check)")
        sys.exit(1)
    print("synth_report: no negative setup slack, every unconstrained endpoint named")


if __name__ == "__main__":
    main()
