#!/usr/bin/env python3
"""Draw of the mutant table's lines (dv/mutants/mutants.tsv): lists the candidate lines, writes a
fixed random source and draws with shuf. The table is drawn once; this script repeats a draw.

  python3 dv/mutants/draw_mutants.py --draw 2 -n 90
      second draw (release 2.0): the candidate lines of the units added since release 1.0
      (UNITS_2 below) into build/mutants/draw2/candidates.txt, the random source
      build/mutants/draw2/draw.rnd (SHA-256 of "arroyo-pmu mutants draw 2 <i>", i = 0, 1, ...),
      then shuf -n 90 --random-source=build/mutants/draw2/draw.rnd
      build/mutants/draw2/candidates.txt, printed in draw order
  python3 dv/mutants/draw_mutants.py --draw 1 -n 120
      the first draw's rule (every candidate line under rtl/, source "arroyo-pmu mutants <i>",
      into build/mutants/draw1/), which repeats the first draw on the RTL of its commit

The candidate-line rule is the first draw's (the draw of the runner of commit 79a1598, unchanged
below): RTL statement lines, without comments, blank lines, declarations, port lists, instance
connections, typedef bodies, assertion macros, preprocessor lines, elaboration checks, lint
sinks, process headers and lines of block structure only.
"""
import argparse
import hashlib
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
OUT = ROOT / "build" / "mutants"

# Units added since release 1.0 (second draw). Every candidate line of each file, except in the
# policy unit's effective-target module, where only the system, cluster and debug holds are new:
# its two lines of the own base target (release 1.0's choice of the dynamic or software target,
# the lines that assign own_base and own_base_o) are left out.
UNITS_2 = (
    "rtl/regs/arp_regs_sec.sv",
    "rtl/regs/arp_reg_access.sv",
    "rtl/regs/arp_irq.sv",
    "rtl/dvfs/arp_avs.sv",
    "rtl/dvfs/arp_avs_regs.sv",
    "rtl/dvfs/arp_dvfs_gov.sv",
    "rtl/dvfs/arp_dvfs_gov_regs.sv",
    "rtl/cluster/arp_cluster.sv",
    "rtl/cluster/arp_cluster_regs.sv",
    "rtl/energy/arp_energy.sv",
    "rtl/energy/arp_energy_acc.sv",
    "rtl/energy/arp_energy_thr.sv",
    "rtl/energy/arp_energy_wupd.sv",
    "rtl/energy/arp_energy_regs.sv",
    "rtl/sys/arp_sys_state.sv",
    "rtl/sys/arp_sys_regs.sv",
    "rtl/wkup/arp_wkup_timer.sv",
    "rtl/wkup/arp_wkup_regs.sv",
    "rtl/dbg/arp_dbg.sv",
    "rtl/policy/arp_pd_tgt.sv",
)
EXCLUDE_2 = {"rtl/policy/arp_pd_tgt.sv": re.compile(r"^assign\s+own_base(_o)?\s*=")}
SEEDS = {1: "arroyo-pmu mutants {i}", 2: "arroyo-pmu mutants draw 2 {i}"}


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


def candidates(draw):
    if draw == 1:
        paths = sorted((ROOT / "rtl").rglob("*.sv"))
    else:
        paths = [ROOT / p for p in UNITS_2]
    lines = []
    for path in paths:
        rel = str(path.relative_to(ROOT))
        skip = EXCLUDE_2.get(rel) if draw == 2 else None
        for num, raw in file_candidates(path):
            if skip and skip.match(raw.strip()):
                continue
            lines.append(f"{rel}:{num}:{raw.strip()}")
    return lines


def random_source(path, seed, size=1 << 17):
    """A fixed pseudo-random byte stream for shuf: SHA-256 of the seed text for i = 0, 1, ..."""
    with open(path, "wb") as out:
        i = 0
        while i * 32 < size:
            out.write(hashlib.sha256(seed.format(i=i).encode()).digest())
            i += 1


def main():
    ap = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    ap.add_argument("--draw", type=int, choices=sorted(SEEDS), required=True)
    ap.add_argument("-n", type=int, required=True, help="lines to draw")
    args = ap.parse_args()
    out = OUT / f"draw{args.draw}"
    out.mkdir(parents=True, exist_ok=True)
    cand, rnd = out / "candidates.txt", out / "draw.rnd"
    cand.write_text("\n".join(candidates(args.draw)) + "\n")
    random_source(rnd, SEEDS[args.draw])
    cmd = ["shuf", "-n", str(args.n), f"--random-source={rnd}", str(cand)]
    res = subprocess.run(cmd, stdout=subprocess.PIPE, text=True, check=True)
    rel = out.relative_to(ROOT)
    print(f"# {sum(1 for _ in cand.open())} candidate lines; shuf -n {args.n} "
          f"--random-source={rel}/draw.rnd {rel}/candidates.txt")
    for i, line in enumerate(res.stdout.splitlines(), 1):
        print(f"{i}\t{line}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
