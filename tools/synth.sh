#!/usr/bin/env bash
# Synthesis run and its summary
set -euo pipefail

usage() {
  echo "usage: $0 OUT_DIR -top T -filelist F -sdc S -lib L.. [-lef L..] [-dont_use C..] [-param N=V..] [-threads N]" >&2
  echo "Passes the options to synth.tcl and writes OUT_DIR/summary.txt. Fails on a missing report," >&2
  echo "a latch, an unmapped cell or a clock that the synthesis estimate misses." >&2
  exit 2
}

(($# >= 1 && $# % 2 == 1)) || usage
out=$1
shift
script_dir=$(cd "$(dirname "$0")" && pwd)

# Check the inputs named on the command line
libraries=()
top=""
arguments=("$@")
for ((i = 0; i < ${#arguments[@]}; i += 2)); do
  option=${arguments[i]}
  value=${arguments[i + 1]:?value missing after $option}
  case $option in
    -filelist | -sdc | -lib | -lef)
      [[ -f $value ]] || { echo "synth: $value not found"; exit 1; }
      ;;
  esac
  [[ $option == -lib ]] && libraries+=("$value")
  [[ $option == -top ]] && top=$value
done
[[ -n $top ]] || usage

# Start from an empty output folder
rm -rf "$out"
mkdir -p "$out"

# Run synthesis
echo "synth: running synthesis, log in $out/synth.log"
start=$(date +%s)
status=0
gatesyn "$script_dir/synth.tcl" "$@" -out "$out" > "$out/synth.log" 2>&1 || status=$?
echo "synth: finished with status $status after $(($(date +%s) - start)) s"
if ((status != 0)); then
  grep -E '^(ERROR|Error)' "$out/synth.log" | head -20 || tail -20 "$out/synth.log"
  exit 1
fi

# Summarize the reports
echo "synth: summarizing the reports"
python3 - "$out" "$top" "${libraries[@]}" << 'EOF'
import re
import sys
from collections import defaultdict

out = sys.argv[1]
top = sys.argv[2]
libraries = sys.argv[3:]


def fail(message):
    print(f"synth: {message}")
    sys.exit(1)


def read(name):
    try:
        with open(f"{out}/{name}") as handle:
            return handle.read()
    except OSError:
        fail(f"report {name} is missing")


# Collect the library cells, and those that are latches
library_cells = set()
latch_cells = set()
for library in libraries:
    text = open(library).read()
    starts = [(m.start(), m.group(1)) for m in re.finditer(r'^\s*cell\s*\(\s*"?(\w+)"?\s*\)', text, re.M)]
    for index, (position, name) in enumerate(starts):
        end = starts[index + 1][0] if index + 1 < len(starts) else len(text)
        library_cells.add(name)
        if re.search(r'^\s*latch\s*\(', text[position:end], re.M):
            latch_cells.add(name)
if not library_cells:
    fail("no cells found in the libraries")

# Read the cell usage of each module
usage = read("cells.txt")
modules = {}
for match in re.finditer(r"^=== (\S+) ===\n(.*?)(?=^=== |\Z)", usage, re.M | re.S):
    name, body = match.groups()
    if name == "design hierarchy":
        continue
    own = re.search(r"^\s*(\d+)\s+([\d.]+) cells$", body, re.M)
    if not own:
        fail(f"cells.txt: module {name} has no cell count")
    cells = {kind: (int(count), float(area)) for count, area, kind in
             re.findall(r"^\s+(\d+)\s+([\d.]+)\s+(\S+)$", body, re.M) if kind != "cells"}
    listed = body.split(" - submodules", 1)[1] if " - submodules" in body else ""
    subs = {kind: int(count) for count, kind in re.findall(r"^\s+(\d+)\s+-\s+(\S+)$", listed, re.M)}
    modules[name] = {"cells": int(own.group(1)), "area": float(own.group(2)), "kinds": cells, "subs": subs}
if top not in modules:
    fail(f"cells.txt: {top} is missing")
hierarchy = re.search(r"^=== design hierarchy ===\n\s*(\d+)\s+([\d.]+) cells$", usage, re.M)
if hierarchy:
    total_cells, total_area = int(hierarchy.group(1)), float(hierarchy.group(2))
elif not modules[top]["subs"]:
    total_cells, total_area = modules[top]["cells"], modules[top]["area"]
else:
    fail("cells.txt: the design hierarchy is missing")

# Count each module by its instances under the top
instances = defaultdict(int)


def walk(name, count):
    instances[name] += count
    for sub, number in modules[name]["subs"].items():
        if sub not in modules:
            fail(f"cells.txt: submodule {sub} of {name} is missing")
        walk(sub, count * number)


walk(top, 1)


def base(name):
    return re.sub(r"(\$.*|__[0-9a-f]+)$", "", name)


# Attribute the cells to the units
units = [
    ("mz_tx", ["mz_tx"]),
    ("mz_shp", ["mz_shp"]),
    ("mz_ec", ["mz_ec"]),
    ("mz_nlms", ["mz_nlms"]),
    ("mz_rx", ["mz_rx"]),
    ("FIFOs", ["mz_dac_fifo", "mz_adc_fifo"]),
    ("mz_pair glue", ["mz_pair"]),
    ("mz_ctl", ["mz_ctl"]),
    ("mz_top glue", ["mz_top"]),
]
per_pair_units = {"mz_tx", "mz_shp", "mz_ec", "mz_nlms", "mz_rx", "FIFOs", "mz_pair glue"}
pairs = sum(count for name, count in instances.items() if base(name) == "mz_pair")
unit_of = {module: label for label, names in units for module in names}

# A unit synthesized on its own counts as one unit
if top != "mz_top":
    units = [(top, [top])]
    unit_of = {base(name): top for name in instances}
figures = defaultdict(lambda: [0, 0.0, 0])
macros = 0
latches = defaultdict(int)
unmapped = defaultdict(int)
for name, count in instances.items():
    label = unit_of.get(base(name))
    if label is None:
        fail(f"cells.txt: module {name} belongs to no unit")
    module = modules[name]
    figures[label][0] += count * module["cells"]
    figures[label][1] += count * module["area"]
    for kind, (number, _) in module["kinds"].items():
        if kind in latch_cells:
            latches[kind] += count * number
        if kind not in library_cells:
            unmapped[kind] += count * number
        elif kind.startswith("RM_"):
            figures[label][2] += count * number
            macros += count * number
sum_cells = sum(figure[0] for figure in figures.values())
sum_area = sum(figure[1] for figure in figures.values())
if sum_cells != total_cells or abs(sum_area - total_area) > 1.0:
    fail(f"cells.txt: units add up to {sum_cells} cells, the hierarchy has {total_cells}")

# Read the figures of the run
log = read("synth.log")
note = re.search(r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); (.*)", log)
if not note:
    fail("synth.log: the result note FLOW-040 is missing")
registers = int(note.group(2))
clock = re.search(r"is (met with|missed by) ([\d.]+) ns", note.group(4))
if not clock:
    fail("synth.log: FLOW-040 gives no slack")
slack = float(clock.group(2)) * (1 if clock.group(1) == "met with" else -1)
out_of_reach = "[FLOW-042]" in log
results = read("results.txt")
worst = re.search(r"^worst slack (\S+)", results, re.M)
negative = re.search(r"^total negative slack (\S+)", results, re.M)
if not worst or not negative:
    fail("results.txt: worst or total negative slack is missing")

# Read the ten worst endpoints of the netlist timing, with and without wires
def worst_paths(name):
    timed = []
    for match in re.finditer(r"^Endpoint (\S+), slack (-?[\d.]+)\nStartpoint (\S+),.*?\n(.*?)^\s+-?[\d.]+\s+slack",
                             read(name), re.M | re.S):
        end, slack, start, rows = match.groups()
        levels = len([row for row in rows.splitlines() if " -> " in row and "/CLK -> " not in row])
        timed.append((float(slack), start, end, levels))
    if len(timed) < 10:
        fail(f"{name}: {len(timed)} paths where 10 were asked for")
    return timed


timed = worst_paths("paths.txt")
unwired = worst_paths("paths_no_wires.txt")


# Split the delay of the worst path into its cells and the wire-load estimate
def arrival(name):
    found = re.search(r"^\s+(-?[\d.]+)\s+arrival at (\S+)", read(name), re.M)
    if not found:
        fail(f"{name}: no arrival time")
    return float(found.group(1)), found.group(2)


worst_arrival, worst_end = arrival("paths.txt")
cells_arrival, cells_end = arrival("worst_no_wires.txt")
if cells_end != worst_end:
    fail(f"worst_no_wires.txt: path ends at {cells_end}, the worst path at {worst_end}")


def short(pin):
    return re.sub(r"\$_[A-Z0-9_]+_/", "/", pin)


# Write the summary
lines = []
lines.append(f"Pairs {pairs}")
lines.append(f"Cells {total_cells}, registers {registers}, area {total_area:.0f} um2, macros {macros}")
lines.append("")
lines.append(f"{'Unit':14} {'Cells/pair':>11} {'Area/pair':>11} {'Cells':>9} {'Area um2':>11} {'Macros':>7}")
for label, _ in units:
    cells, area, unit_macros = figures[label]
    if label in per_pair_units and pairs:
        lines.append(f"{label:14} {cells // pairs:11d} {area / pairs:11.0f} {cells:9d} {area:11.0f} {unit_macros:7d}")
    else:
        lines.append(f"{label:14} {'':11} {'':11} {cells:9d} {area:11.0f} {unit_macros:7d}")
lines.append(f"{'Total':14} {'':11} {'':11} {total_cells:9d} {total_area:11.0f} {macros:7d}")
lines.append("")
lines.append(f"Setup slack {slack:.3f} ns by the synthesis estimate: {note.group(4)}")
lines.append(f"Netlist timing, ideal clocks, wires by area and fan-out, before repair: worst slack {float(worst.group(1)):.3f} ns, "
             f"total negative slack {float(negative.group(1)):.3f} ns")
for path_slack, start, end, levels in timed[:10]:
    lines.append(f"  {path_slack:8.3f} {levels:4d} levels  {short(start)} -> {short(end)}")
lines.append(f"Worst path {worst_arrival:.3f} ns: {cells_arrival:.3f} ns from its cells alone, "
             f"{worst_arrival - cells_arrival:.3f} ns from the wire-load estimate")
lines.append(f"The same without wire loads: worst slack {unwired[0][0]:.3f} ns")
for path_slack, start, end, levels in unwired[:10]:
    lines.append(f"  {path_slack:8.3f} {levels:4d} levels  {short(start)} -> {short(end)}")
lines.append("")
lines.append(f"Latches {sum(latches.values())}" + "".join(f", {k} {v}" for k, v in sorted(latches.items())))
lines.append(f"Unmapped cells {sum(unmapped.values())}" + "".join(f", {k} {v}" for k, v in sorted(unmapped.items())))
if out_of_reach:
    lines.append("The clock was out of reach and synthesis aimed at a longer period (FLOW-042)")
summary = "\n".join(lines) + "\n"
with open(f"{out}/summary.txt", "w") as handle:
    handle.write(summary)
print(summary, end="")

if latches or unmapped:
    fail("the netlist holds latches or unmapped cells")
if out_of_reach or slack < 0:
    fail("the clock is missed by the synthesis estimate")
EOF
echo "synth: summary in $out/summary.txt"
