#!/usr/bin/env python3
# Layout report check
import re
import sys

if len(sys.argv) != 4:
    sys.exit("usage: mz_pnr_check.py BLOCK REPORTS_DIR LOGS_DIR")
block, reports, logs = sys.argv[1:]
CORNERS = ("slow", "fast")
errors = []


def read(path):
    try:
        with open(path) as handle:
            return handle.read()
    except OSError:
        sys.exit(f"check: {block}: {path} is missing")


# Lines that a report of the worst paths may hold
PATH_LINES = [
    r"$",
    r"-+$",
    r"(Startpoint|Endpoint|Path Group|Path Type|Corner): \S.*",
    r"\s+\(.*\)$",
    r"\s+Delay\s+Time\s+Description$",
    r"\s*(-?\d+\.\d+\s+)?-?\d+\.\d+\s+([\^v]\s+)?\S.*",
    r"No paths found\.",
]

# Read the sign-off report, section by section
cells = macros = nets = unrouted = None
area = utilization = None
slack = {}
section = None
for number, line in enumerate(read(f"{reports}/6_mz_signoff.rpt").splitlines(), 1):
    if match := re.match(r"cells (\d+) macros (\d+)$", line):
        cells, macros = int(match[1]), int(match[2])
    elif match := re.match(r"nets (\d+) unrouted (\d+)$", line):
        nets, unrouted = int(match[1]), int(match[2])
    elif re.match(r"unrouted \S+$", line):
        errors.append(f"net {line.split()[1]} is not routed")
    elif match := re.match(r"Design area ([\d.]+) um?\^2 ([\d.]+)% utilization\.$", line):
        area, utilization = float(match[1]), float(match[2])
    elif match := re.match(r"== corner (\w+) (max|min)$", line):
        section = (match[1], match[2])
        slack[section] = []
    elif match := re.match(r"\s*(-?\d+\.\d+)\s+slack \((MET|VIOLATED)\)$", line):
        if section is None:
            errors.append(f"6_mz_signoff.rpt:{number}: slack outside a corner section")
        else:
            slack[section].append(float(match[1]))
    elif section is not None and any(re.match(pattern, line) for pattern in PATH_LINES):
        continue
    else:
        errors.append(f"6_mz_signoff.rpt:{number}: unparsed line: {line.strip()}")

# Check that every figure was found
for name, value in [("cell count", cells), ("net count", nets), ("design area", area)]:
    if value is None:
        errors.append(f"6_mz_signoff.rpt: the {name} is missing")
for corner in CORNERS:
    for delay in ("max", "min"):
        if not slack.get((corner, delay)):
            errors.append(f"6_mz_signoff.rpt: no {delay} path at the {corner} corner")

# Count the router's violations after its last pass
route_log = read(f"{logs}/5_2_route.log")
counts = re.findall(r"Number of violations = (\d+)", route_log)
if not counts:
    errors.append("5_2_route.log: the router gives no violation count")
drc = int(counts[-1]) if counts else None
drc_report = read(f"{reports}/5_route_drc.rpt")
listed = len(re.findall(r"^violation type:", drc_report, re.M))

# Print the figures
print(f"check: {block}: {cells} cells, {macros} macros, area {area} um2, utilization {utilization} %")
print(f"check: {block}: {nets} nets, {unrouted} unrouted, {drc} router violations, {listed} listed")
worst = {}
for corner in CORNERS:
    for delay in ("max", "min"):
        values = slack.get((corner, delay)) or [float("nan")]
        worst[corner, delay] = min(values)
    print(f"check: {block}: {corner} corner, worst setup slack {worst[corner, 'max']:.3f} ns, "
          f"worst hold slack {worst[corner, 'min']:.3f} ns")

# Judge them
if unrouted:
    errors.append(f"{unrouted} nets are not routed")
if drc or listed:
    errors.append(f"the router left {max(drc or 0, listed)} violations")
for (corner, delay), value in worst.items():
    if not value >= 0:
        errors.append(f"{'setup' if delay == 'max' else 'hold'} slack {value:.3f} ns at the {corner} corner")
for error in errors:
    print(f"check: {block}: {error}")
print(f"check: {block}: {'FAILED' if errors else 'PASSED'}")
sys.exit(1 if errors else 0)
