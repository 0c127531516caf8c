#!/usr/bin/env python3
"""Unit-by-unit layout of the Bring-up configuration (make pnr).

  pnr_units.py list <build folder>              the units and their parameters
  pnr_units.py run  <build folder> [unit ...]   lay out, time and check every unit (or those named)
  pnr_units.py check <build folder> unit ...     time and check units whose flow has completed

list: elaborates arp_pmu_bringup with slang (--ast-json) and takes every module instance of
  arp_pmu_top (inside its generate blocks too, not below another instance) with the values of
  its parameters as elaboration gave them: topology tables and structures come as sized
  literals. Instances with the same module and the same values are one unit, laid out once
  (slang elaborates them into one body). Writes <build>/units.json and, per unit,
  <build>/<unit>/unit.mk (the module and VERILOG_TOP_PARAMS that syn/config_unit.mk reads).
run: the stock OpenROAD flow per unit (syn/config_unit.mk, syn/constraints_unit.sdc) from
  synthesis to the final stage, then syn/sta_final.tcl (both corners, setup and hold, propagated
  clocks, extracted parasitics) and syn/flow_report.py pnr on its reports. PNR_CORES (default 4)
  bounds the flow threads of all units together: a synthesis takes one thread, a layout one or,
  above PNR_BIG_CELLS cells (default 5000), two; the largest elaborations are synthesized first
  and each unit is laid out as soon as it is synthesized, the largest first. A layout that does
  not fit holds back smaller layouts and syntheses unless a two-thread layout runs (then the
  threads left over take the next layouts that fit). Every unit starts from scratch (its earlier
  results removed). The core utilization is 40 %, lower for a unit whose pins need a longer die
  perimeter (layout.mk, read by syn/config_unit.mk).
check: the timing, routing check and report of run for units whose flow reached its final stage
  (6_final.odb) in a run that was stopped before its own check; fails like run.
  Prints one line per unit and a summary; exits non-zero if any unit fails any step or check.
"""
import json
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
TOP = "arp_pmu_bringup"
CORE = "arp_pmu_top"
RAM_MODEL = "dv/models/fakeram7_128x64.sv"


def fail(msg):
    sys.exit(f"pnr_units: {msg}")


def elaborate(build):
    """Instances of arp_pmu_top in the Bring-up elaboration: [(path, module, params, body)]."""
    ast = build / "bringup_ast.json"
    # The RAM macro's simulation model stands for the macro (a black box to the flow), as in the
    # lint run: slang needs a module of that name to elaborate the design
    cmd = ["slang", "-f", "rtl/arp_pmu_bringup.f", RAM_MODEL, "--top", TOP, "-q", "--ast-json",
           str(ast)]
    r = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    if r.returncode or not ast.is_file():
        fail(f"slang elaboration failed:\n{r.stdout}{r.stderr}")
    design = json.loads(ast.read_text())["design"]
    tops = [m for m in design["members"] if m.get("kind") == "Instance" and m["name"] == TOP]
    if len(tops) != 1:
        fail(f"no single {TOP} in the elaboration")
    core = [m for m in tops[0]["body"]["members"]
            if m.get("kind") == "Instance" and isinstance(m["body"], dict) and
            m["body"]["name"] == CORE]
    if len(core) != 1:
        fail(f"no single {CORE} instance in {TOP}")
    out = []

    def walk(o, path):
        kind = o.get("kind")
        if kind == "Instance":
            body = o["body"]
            name = ".".join(path + [o["name"]])
            if isinstance(body, dict):
                params = [(p["name"], p["value"]) for p in body["members"]
                          if p["kind"] == "Parameter" and p.get("isPort")]
                if any(p["kind"] == "TypeParameter" for p in body["members"]):
                    fail(f"type parameter in {name}: not supported")
                out.append((name, body["name"], params, str(body["addr"]), len(json.dumps(body))))
            else:
                # A body slang already elaborated with the same values: "<addr> <module>"
                addr, _, mod = str(body).partition(" ")
                out.append((name, mod, None, addr, 0))
        elif kind == "GenerateBlockArray":
            for m in o["members"]:
                if m["kind"] == "GenerateBlock":
                    walk(m, path + [f"{o['name']}[{m['constructIndex']}]"])
        elif kind == "GenerateBlock":
            if not o.get("isUninstantiated"):
                for m in o["members"]:
                    walk(m, path + [o["name"]] if o["name"] else path)

    for m in core[0]["body"]["members"]:
        walk(m, [])
    return out


def units_of(insts):
    """One unit per distinct elaboration: name, module, parameters, instances."""
    by_addr, order = {}, []
    for path, mod, params, addr, size in insts:
        if addr not in by_addr:
            if params is None:
                fail(f"instance {path} refers to a body not seen before")
            by_addr[addr] = {"module": mod, "params": params, "instances": [], "size": size}
            order.append(addr)
        by_addr[addr]["instances"].append(path)
    per_mod = {}
    for a in order:
        per_mod.setdefault(by_addr[a]["module"], []).append(a)
    units = []
    for a in order:
        u = by_addr[a]
        name = u["module"].removeprefix("arp_")
        if len(per_mod[u["module"]]) > 1:
            # Several elaborations of one module: named after the first instance's index
            idx = re.findall(r"\[(\d+)\]", u["instances"][0])
            name += "_" + "_".join(idx) if idx else f"_{per_mod[u['module']].index(a)}"
        units.append({"unit": name, **u})
    names = [u["unit"] for u in units]
    if len(set(names)) != len(names):
        fail(f"unit names not unique: {names}")
    return units


def do_list(build):
    build.mkdir(parents=True, exist_ok=True)
    units = units_of(elaborate(build))
    (build / "units.json").write_text(json.dumps(units, indent=1) + "\n")
    for u in units:
        d = build / u["unit"]
        d.mkdir(exist_ok=True)
        params = " ".join(f"{k} {v}" for k, v in u["params"])
        text = (f"# Written by syn/pnr_units.py list from the Bring-up elaboration\n"
                f"export UNIT_MODULE        = {u['module']}\n"
                f"export VERILOG_TOP_PARAMS = {params}\n")
        f = d / "unit.mk"
        if not f.is_file() or f.read_text() != text:
            f.write_text(text)
    for u in units:
        print(f"{u['unit']:<20} {u['module']:<20} {len(u['instances'])} instance(s): "
              f"{', '.join(u['instances'])}")
        for k, v in u["params"]:
            print(f"{'':<22}{k} = {v}")
    return units


# ---------------------------------------------------------------------------------------------
# run
# ---------------------------------------------------------------------------------------------
def flow_cmd(udir, unit, cores, *targets):
    return ["env", "-u", "MAKEFLAGS", "-u", "MAKELEVEL", "-u", "MAKEOVERRIDES",
            "make", "--no-print-directory", "-f", f"{os.environ['FLOW_HOME']}/Makefile",
            f"DESIGN_CONFIG={ROOT}/syn/config_unit.mk", f"PROJECT_ROOT={ROOT}",
            f"UNIT={unit}", f"UNIT_DIR={udir}", f"NUM_CORES={cores}", *targets]


def synth_cells(udir, unit):
    stat = udir / "reports" / "asap7" / unit / "base" / "synth_stat.txt"
    if not stat.is_file():
        return None
    cells = re.findall(r"^\s*(\d+)\s+[\d.eE+-]+\s+cells\s*$", stat.read_text(), re.M)
    return int(cells[-1]) if cells else None


class Job:
    def __init__(self, unit, udir, stage, cores):
        self.unit, self.udir, self.stage, self.cores = unit, udir, stage, cores
        self.t0 = time.time()
        self.steps = []
        if stage == "synth":
            self.steps = [("synth.log", flow_cmd(udir, unit, 1, "synth"))]
        else:
            self.steps = [] if stage == "check" else [("flow.log", flow_cmd(udir, unit, cores))]
            self.steps += [
                ("sta.log", flow_cmd(udir, unit, cores, "run",
                                     f"RUN_SCRIPT={ROOT}/syn/sta_final.tcl",
                                     "RUN_LOG_NAME_STEM=sta_final")),
                ("report.txt", [sys.executable, str(ROOT / "syn" / "flow_report.py"), "pnr",
                                str(udir), unit, "--unit"]),
            ]
        self.proc = None
        self.rc = None
        self.next_step()

    def next_step(self):
        log, cmd = self.steps.pop(0)
        self.log = self.udir / log
        fh = open(self.log, "a" if log != "report.txt" else "w")
        self.proc = subprocess.Popen(cmd, cwd=self.udir, stdout=fh, stderr=subprocess.STDOUT)
        fh.close()

    def poll(self):
        """None while running, else the exit code of the failed step or 0."""
        rc = self.proc.poll()
        if rc is None:
            return None
        if rc == 0 and self.steps:
            self.next_step()
            return None
        self.rc = rc
        return rc


def port_bits(udir, unit, module):
    """Port bits of the synthesized unit (its top module in the flow's netlist)."""
    net = udir / "results" / "asap7" / unit / "base" / "1_2_yosys.v"
    if not net.is_file():
        fail(f"no netlist {net}")
    text = net.read_text()
    m = re.search(rf"^module\s+\\?{re.escape(module)}\s*\(.*?^endmodule", text, re.M | re.S)
    if not m:
        fail(f"no module {module} in {net}")
    bits = 0
    for d in re.finditer(r"^\s*(?:input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?"
                         r"([^;]+);", m[0], re.M):
        width = abs(int(d[1]) - int(d[2])) + 1 if d[1] else 1
        bits += width * len([n for n in d[3].split(",") if n.strip()])
    return bits


def floorplan(udir, unit, module):
    """The core utilization of the unit's floorplan: 40 %, or lower where the pins need a longer
    die perimeter than that gives. The pin placer offers about one position per 0.096 um of
    perimeter on its two layers (measured: 2,088 positions on 206.4 um); 0.12 um a pin is asked
    for (25 % spare), the die square, the core 1 um inside it (the flow's core margin)."""
    stat = (udir / "reports" / "asap7" / unit / "base" / "synth_stat.txt").read_text()
    area = re.findall(r"^\s*Chip area for (?:top )?module '\\?[^']*':\s+([\d.]+)\s*$", stat,
                      re.M)
    if not area:
        fail(f"no area in the synthesis statistics of {unit}")
    pins = port_bits(udir, unit, module)
    core_side = pins * 0.12 / 4.0 - 2.0
    util = 40.0
    if core_side > 0:
        util = min(util, 100.0 * float(area[-1]) / core_side ** 2)
    (udir / "layout.mk").write_text(
        "# Written by syn/pnr_units.py run after the unit's synthesis\n"
        f"# {pins} port bits, {float(area[-1]):.1f} um^2 of cells\n"
        f"export UNIT_CORE_UTILIZATION = {util:.1f}\n")
    return pins, util


def do_run(build, only):
    cores = int(os.environ.get("PNR_CORES", "4"))
    big = int(os.environ.get("PNR_BIG_CELLS", "5000"))
    if cores < 1:
        fail("PNR_CORES must be at least 1")
    if not os.environ.get("FLOW_HOME"):
        fail("missing OpenROAD flow: FLOW_HOME")
    listed = do_list(build)
    module = {u["unit"]: u["module"] for u in listed}
    units = [u["unit"] for u in listed]
    for u in only:
        if u not in units:
            fail(f"unknown unit {u}")
    units = only or units
    # Synthesis order: the largest elaborations first (size of the unit's elaborated body in
    # the elaboration's dump), so that the long layouts start early
    weight = {u["unit"]: u["size"] for u in listed}
    synth_q = sorted(units, key=lambda u: -weight.get(u, 0))
    layout_q = []
    t_start = time.time()
    results, cells, fplan = {}, {}, {}

    # Every unit from scratch: nothing of an earlier run is reused
    for u in units:
        for f in ("synth.log", "flow.log", "sta.log", "report.txt", "layout.mk"):
            if (build / u / f).exists():
                (build / u / f).unlink()
        for d in ("logs", "reports", "results", "objects"):
            shutil.rmtree(build / u / d, ignore_errors=True)

    def stamp():
        return time.strftime("%H:%M:%S")

    running = []
    while synth_q or layout_q or running:
        used = sum(j.cores for j in running)
        # Layouts first, largest first. A layout that does not fit yet holds back the smaller
        # layouts and new syntheses, unless a layout of two threads is running: the waiting one
        # then gets those threads when it ends, and the threads left over meanwhile take the
        # next layouts that fit (one thread each) and syntheses.
        layout_q.sort(key=lambda u: -cells[u])
        blocked = False
        backfill = False
        for u in list(layout_q):
            w = min(2 if cells[u] > big else 1, cores)
            if used + w > cores:
                if not backfill:
                    backfill = any(j.cores > 1 for j in running)
                    blocked = not backfill
                if blocked:
                    break
                continue
            layout_q.remove(u)
            running.append(Job(u, build / u, "layout", w))
            used += w
            print(f"[{stamp()}] layout {u} started ({w} thread{'s' if w > 1 else ''}; "
                  f"{cells[u]} cells, {fplan[u][0]} port bits, core utilization "
                  f"{fplan[u][1]:.1f} %)", flush=True)
        while synth_q and not blocked and used + 1 <= cores:
            u = synth_q.pop(0)
            running.append(Job(u, build / u, "synth", 1))
            used += 1
            print(f"[{stamp()}] synth {u} started", flush=True)
        time.sleep(5)
        for j in list(running):
            rc = j.poll()
            if rc is None:
                continue
            running.remove(j)
            mins = (time.time() - j.t0) / 60.0
            ok = rc == 0
            if ok and j.stage == "synth":
                cells[j.unit] = synth_cells(build / j.unit, j.unit)
                ok = cells[j.unit] is not None
                if ok:
                    fplan[j.unit] = floorplan(build / j.unit, j.unit, module[j.unit])
                    layout_q.append(j.unit)
            results.setdefault(j.unit, {})[j.stage] = (ok, mins, str(j.log))
            print(f"[{stamp()}] {j.stage} {j.unit} {'passed' if ok else 'FAILED'} in "
                  f"{mins:.1f} min" + ("" if ok else f" (see {j.log})"), flush=True)

    print(f"\nunit-by-unit layout of {TOP}: {len(units)} units, "
          f"{(time.time() - t_start) / 60.0:.1f} min")
    bad = []
    for u in units:
        r = results.get(u, {})
        ok = r.get("synth", (False,))[0] and r.get("layout", (False,))[0]
        print(f"{u:<20} {cells.get(u) or '-':>7} cells  "
              f"{'passed' if ok else 'FAILED'}  "
              f"{r.get('layout', r.get('synth', (0, 0.0)))[1]:.1f} min")
        if (build / u / "report.txt").is_file():
            for ln in (build / u / "report.txt").read_text().splitlines():
                print(f"    {ln}")
        if not ok:
            bad.append(u)
    if bad:
        fail(f"layout FAILED for {len(bad)} unit(s): {' '.join(bad)}")
    print("pnr_units: every unit passed")


def do_check(build, names):
    known = {u["unit"] for u in json.loads((build / "units.json").read_text())}
    bad = []
    for u in names:
        if u not in known:
            fail(f"unknown unit {u}")
        final = build / u / "results" / "asap7" / u / "base" / "6_final.odb"
        if not final.is_file():
            print(f"{u}: no routed design {final}")
            bad.append(u)
            continue
        j = Job(u, build / u, "check", 1)
        while j.poll() is None:
            time.sleep(5)
        print(f"{u}: check {'passed' if j.rc == 0 else 'FAILED'}")
        for ln in (build / u / "report.txt").read_text().splitlines():
            print(f"    {ln}")
        if j.rc:
            bad.append(u)
    if bad:
        fail(f"check FAILED for {len(bad)} unit(s): {' '.join(bad)}")
    print("pnr_units: every unit checked passed")


def main():
    if len(sys.argv) < 3 or sys.argv[1] not in ("list", "run", "check"):
        fail("usage: pnr_units.py list|run|check <build folder> [unit ...]")
    build = pathlib.Path(sys.argv[2]).resolve()
    if sys.argv[1] == "list":
        if len(sys.argv) != 3:
            fail("list takes no unit")
        do_list(build)
    elif sys.argv[1] == "check":
        if len(sys.argv) < 4:
            fail("check takes the units to check")
        do_check(build, sys.argv[3:])
    else:
        do_run(build, sys.argv[3:])


if __name__ == "__main__":
    main()
