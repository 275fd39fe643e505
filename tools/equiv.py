#!/usr/bin/env python3
# usage: tools/equiv.py TOP NETLIST STAGES OUT_DIR [-Gname=value..] [-bMODULE..]
# liberty files come in $SYNTH_LIBS, macros last; threads in $SYNTH_THREADS; the wall budget in
# seconds in $EQUIV_BUDGET and the memory budget in GB in $EQUIV_MEMORY; STAGES is the --stages
# folder of the synthesis, or - for none; each MODULE is a black box of the netlist, compared at
# its pins; rst_ni is held low for $EQUIV_RESET_CYCLES cycles, 1 unless given, and a top without
# rst_ni (a RAM tile) is compared from any start

import os
import re
import shutil
import subprocess
import sys
import time

SOURCES = ["-f", "rtl/lpm.f", "-f", "syn/macros.f", "-y", "rtl"]
# an x of these kinds in the reference is a value that the rtl leaves open, such as a read past the
# end of an array, so the netlist may take any value there
OPEN_FINDINGS = {"x", "undriven", "full_case", "parallel_case"}
# cells of the layout that hold no logic
LAYOUT_CELLS = re.compile(r"^\s*((?:TAPCELL|FILLER|DECAP)\w*)\s")


def layout_cells(netlist):
    names = set()
    with open(netlist) as handle:
        for line in handle:
            found = LAYOUT_CELLS.match(line)
            if found:
                names.add(found.group(1))
    return sorted(names)


def findings(path):
    kinds = {}
    with open(path) as handle:
        for line in handle:
            words = line.split(maxsplit=1)
            if words and words[0] in OPEN_FINDINGS:
                kinds.setdefault(words[0], []).append(words[1].strip() if len(words) > 1 else "")
    return kinds


def has_reset(netlist, top):
    with open(netlist) as handle:
        text = handle.read()
    header = re.search(r"\bmodule\s+" + re.escape(top) + r"\b(.*?);", text, re.S)
    return bool(header and re.search(r"\brst_ni\b", header.group(1)))


def quoted(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


def main():
    if len(sys.argv) < 5:
        sys.exit("usage: tools/equiv.py TOP NETLIST STAGES OUT_DIR [-Gname=value..] [-bMODULE..]")
    top, netlist, stages, out = sys.argv[1:5]
    params = [word for word in sys.argv[5:] if word.startswith("-G")]
    boxes = [word[2:] for word in sys.argv[5:] if word.startswith("-b")]
    libs = os.environ["SYNTH_LIBS"].split()
    threads = os.environ.get("SYNTH_THREADS", "2")
    budget = os.environ.get("EQUIV_BUDGET", "3600")
    memory = os.environ.get("EQUIV_MEMORY", "8")
    reset_cycles = os.environ.get("EQUIV_RESET_CYCLES", "1")

    # the checker refuses links and inputs in its own folder, so the inputs are copied one folder down
    out = os.path.realpath(out)
    shutil.rmtree(out, ignore_errors=True)
    inputs = os.path.join(out, "in")
    os.makedirs(inputs)
    shutil.copy(netlist, os.path.join(inputs, "net.v"))
    hints = []
    if stages != "-":
        shutil.copytree(os.path.realpath(stages), os.path.join(inputs, "stages"), symlinks=False)
        hints = ["in/stages"]

    # reference of the rtl as it stands, macros left as library cells
    command = ["gatesyn", "ref", "--top", top, "-o", os.path.join(inputs, "ref.v"),
               "--findings", os.path.join(inputs, "findings.txt")]
    for lib in libs:
        command += ["--lib", lib]
    for box in boxes:
        command += ["--blackbox", box]
    if boxes:
        command.append("--boxes-by-parameters")
    with open(os.path.join(out, "ref.log"), "w") as log:
        result = subprocess.run(command + params + SOURCES, stdout=log, stderr=subprocess.STDOUT)
    if result.returncode != 0:
        sys.exit(f"reference of {top} failed, see {out}/ref.log")
    open_values = findings(os.path.join(inputs, "findings.txt"))
    for kind, places in sorted(open_values.items()):
        print(f"reference finding {kind}: {len(places)}, such as {places[0]}")
    golden_x = "dont_care" if open_values else "free"
    print(f"golden_x: {golden_x}")

    ignored = layout_cells(netlist)
    with open(os.path.join(out, "job.yaml"), "w") as job:
        job.write("input_paths:\n")
        job.write("  - ['in/ref.v', 'in/ref.v.boxes']\n")
        job.write("  - ['in/net.v', 'in/ref.v.boxes']\n")
        job.write(f"verilog_design1_top: '{top}'\n")
        job.write(f"verilog_design2_top: '{top}'\n")
        job.write(f"liberty_files: {quoted(libs)}\n")
        job.write(f"mode: replace\ngolden_x: {golden_x}\ncoarse_cells: true\n")
        job.write("clock: ['clk_i']\n")
        if has_reset(netlist, top):
            job.write(f"reset: {{rst_ni: 0}}\nreset_cycles: {reset_cycles}\n")
        if hints:
            job.write(f"hints: {quoted(hints)}\n")
        if ignored:
            job.write(f"ignored_cells: {quoted(ignored)}\n")
        job.write(f"budget_wall_s: {budget}\nbudget_rss_gb: {memory}\nthreads: {threads}\n")
        job.write("report_json: 'report.json'\nlog_file: 'eqcheck.log'\n")

    # only exit 0 is a proof; 2 is no answer
    start = time.monotonic()
    with open(os.path.join(out, "eqcheck.txt"), "w") as log:
        result = subprocess.run(["eqcheck", "--config", "job.yaml"], cwd=out, stdout=log,
                                stderr=subprocess.STDOUT)
    seconds = time.monotonic() - start
    verdict = ""
    with open(os.path.join(out, "eqcheck.txt")) as log:
        for line in log:
            if "Verdict:" in line:
                verdict = line.split("Verdict:", 1)[1].strip()
    print(f"{top}: eqcheck exit {result.returncode} in {seconds:.0f} s: {verdict or 'no verdict'}")
    sys.exit(0 if result.returncode == 0 else 1)


if __name__ == "__main__":
    main()
