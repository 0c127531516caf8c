#!/usr/bin/env python3
"""Unit-by-unit layout of the Bring-up configuration (make pnr).

  pnr_units.py list <build folder>              the units and their parameters
  pnr_units.py run  <build folder> [unit ...]   lay out, time and check every unit (or those named)

list: elaborates arp_pmu_bringup with slang (--ast-json) and takes every module instance of
  arp_pmu_top (inside its generate blocks too, not below another instance) with the values of
  its parameters as elaboration gave them: topology tables and structures come as sized
  literals. Instances with the same module and the same values are one unit, laid out once
  (slang elaborates them into one body). Writes <build>/units.json and, per unit,
  <build>/<unit>/unit.mk (the module and VERILOG_TOP_PARAMS that syn/config_unit.mk reads).
run: the stock OpenROAD flow per unit (syn/config_unit.mk, syn/constraints_unit.sdc) from
  synthesis to the final stage, then syn/sta_final.tcl (both corners, setup and hold, propagated
  clocks, extracted parasitics) and syn/flow_report.py pnr on its reports. PNR_CORES (default 4)
  bounds the flow threads of all units together: the units are synthesized one thread each, then
  laid out largest first, a unit above PNR_BIG_CELLS cells (default 5000) with two threads.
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


def fail(msg):
    sys.exit(f"pnr_units: {msg}")


def elaborate(build):
    """Instances of arp_pmu_top in the Bring-up elaboration: [(path, module, params, body)]."""
    ast = build / "bringup_ast.json"
    cmd = ["slang", "-f", "rtl/arp_pmu_bringup.f", "--top", TOP, "-q", "--ast-json", str(ast)]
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
                out.append((name, body["name"], params, str(body["addr"])))
            else:
                # A body slang already elaborated with the same values: "<addr> <module>"
                addr, _, mod = str(body).partition(" ")
                out.append((name, mod, None, addr))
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
    for path, mod, params, addr in insts:
        if addr not in by_addr:
            if params is None:
                fail(f"instance {path} refers to a body not seen before")
            by_addr[addr] = {"module": mod, "params": params, "instances": []}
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
            self.steps = [
                ("flow.log", flow_cmd(udir, unit, cores)),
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


def do_run(build, only):
    cores = int(os.environ.get("PNR_CORES", "4"))
    big = int(os.environ.get("PNR_BIG_CELLS", "5000"))
    if cores < 1:
        fail("PNR_CORES must be at least 1")
    if not os.environ.get("FLOW_HOME"):
        fail("missing OpenROAD flow: FLOW_HOME")
    units = [u["unit"] for u in do_list(build)]
    for u in only:
        if u not in units:
            fail(f"unknown unit {u}")
    units = only or units
    t_start = time.time()
    results = {}

    def schedule(stage, order, weight):
        pending = list(order)
        running = []
        while pending or running:
            used = sum(j.cores for j in running)
            for u in list(pending):
                w = min(weight(u), cores)
                if used + w <= cores:
                    pending.remove(u)
                    running.append(Job(u, build / u, stage, w))
                    used += w
                    print(f"[{time.strftime('%H:%M:%S')}] {stage} {u} started "
                          f"({w} thread{'s' if w > 1 else ''})", flush=True)
            time.sleep(5)
            for j in list(running):
                rc = j.poll()
                if rc is None:
                    continue
                running.remove(j)
                mins = (time.time() - j.t0) / 60.0
                ok = rc == 0
                results.setdefault(j.unit, {})[stage] = (ok, mins, str(j.log))
                print(f"[{time.strftime('%H:%M:%S')}] {stage} {j.unit} "
                      f"{'passed' if ok else 'FAILED'} in {mins:.1f} min"
                      + ("" if ok else f" (see {j.log})"), flush=True)

    # Every unit from scratch: nothing of an earlier run is reused
    for u in units:
        for f in ("synth.log", "flow.log", "sta.log", "report.txt"):
            if (build / u / f).exists():
                (build / u / f).unlink()
        for d in ("logs", "reports", "results", "objects"):
            shutil.rmtree(build / u / d, ignore_errors=True)
    schedule("synth", units, lambda u: 1)
    cells = {u: synth_cells(build / u, u) for u in units}
    ready = [u for u in units if results[u]["synth"][0] and cells[u] is not None]
    ready.sort(key=lambda u: -cells[u])
    schedule("layout", ready, lambda u: 2 if cells[u] > big else 1)

    print(f"\nunit-by-unit layout of {TOP}: {len(units)} units, "
          f"{(time.time() - t_start) / 60.0:.1f} min")
    bad = []
    for u in units:
        r = results.get(u, {})
        ok = r.get("synth", (False,))[0] and r.get("layout", (False,))[0]
        print(f"{u:<20} {cells.get(u) or '-':>7} cells  "
              f"{'passed' if ok else 'FAILED'}  "
              f"{r.get('layout', r.get('synth', (0, 0.0)))[1]:.1f} min")
        if ok:
            rep = (build / u / "report.txt").read_text()
            for ln in rep.splitlines():
                print(f"    {ln}")
        else:
            bad.append(u)
    if bad:
        fail(f"layout FAILED for {len(bad)} unit(s): {' '.join(bad)}")
    print("pnr_units: every unit passed")


def main():
    if len(sys.argv) < 3 or sys.argv[1] not in ("list", "run"):
        fail("usage: pnr_units.py list|run <build folder> [unit ...]")
    build = pathlib.Path(sys.argv[2]).resolve()
    if sys.argv[1] == "list":
        if len(sys.argv) != 3:
            fail("list takes no unit")
        do_list(build)
    else:
        do_run(build, sys.argv[3:])


if __name__ == "__main__":
    main()
