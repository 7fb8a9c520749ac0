#!/usr/bin/env python3
"""Coverage figures and cover points from Verilator coverage data."""
import argparse
import fnmatch
import os
import re
import sys
from collections import defaultdict

TARGET = 90.0
FIGURES = ("line", "branch")


def fail(message):
    print("coverage: FAIL " + message)
    sys.exit(1)


def read_points(paths):
    """Sum the counts of every point over all data files, and note which file hit it."""
    points = defaultdict(int)
    hitters = defaultdict(set)
    for path in paths:
        run = path.rsplit("/", 1)[-1].removesuffix(".dat")
        if not os.path.isfile(path):
            fail(f"no coverage data at {path}")
        with open(path, encoding="utf-8", errors="replace") as data:
            for number, line in enumerate(data, 1):
                if line.startswith("#") or not line.strip():
                    continue
                match = re.match(r"^C '(.*)' (\d+)$", line.rstrip("\n"))
                if not match:
                    fail(f"{path}:{number} is not a coverage point")
                points[match.group(1)] += int(match.group(2))
                if int(match.group(2)):
                    hitters[match.group(1)].add(run)
    return points, hitters


def parse_key(key):
    fields = {}
    for item in key.split("\x01"):
        if "\x02" in item:
            name, value = item.split("\x02", 1)
            fields[name] = value
    return fields


def cover_name(fields):
    """Bound instance without its u_ prefix, then the label."""
    parts = fields.get("h", "").split(".")
    label = fields.get("o", "") or f"{fields.get('f')}:{fields.get('l')}"
    instance = parts[-2] if len(parts) > 1 else "top"
    return f"{instance.removeprefix('u_')}.{label}"


def read_exclusions(path):
    """File pattern, source text or *, reason."""
    rules = []
    with open(path, encoding="utf-8") as table:
        for number, line in enumerate(table, 1):
            if line.startswith("#") or not line.strip():
                continue
            columns = line.rstrip("\n").split("\t")
            if len(columns) != 3 or not columns[2].strip():
                fail(f"{path}:{number} needs a file pattern, a source text and a reason")
            rules.append({"file": columns[0], "text": " ".join(columns[1].split()),
                          "reason": columns[2], "used": 0})
    return rules


def read_known(path):
    known = {}
    with open(path, encoding="utf-8") as table:
        for line in table:
            line = line.split("#", 1)[0].strip()
            if line:
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def source_line(cache, name, number):
    if name not in cache:
        try:
            with open(name, encoding="utf-8") as source:
                cache[name] = source.read().split("\n")
        except OSError:
            cache[name] = []
    lines = cache[name]
    return lines[number - 1] if 0 < number <= len(lines) else ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("data", nargs="+")
    args = parser.parse_args()

    points, hitters = read_points(args.data)
    if not points:
        fail("no coverage points in the data")
    rules = read_exclusions(args.exclusions)
    known = read_known(args.known)
    cache = {}

    # Merge every point over the instances of its module
    merged = defaultdict(int)
    for key, count in points.items():
        fields = parse_key(key)
        page = fields.get("page", "")
        kind = page.split("/", 1)[0].removeprefix("v_")
        name = fields.get("f", "")
        line = int(fields.get("l", "0") or 0)
        ident = (kind, name, line, fields.get("n", ""), fields.get("o", ""))
        merged[ident] += count

    # Count line and branch points of the design, less the exclusions
    totals = {kind: [0, 0] for kind in FIGURES}
    missed = defaultdict(list)
    excluded = 0
    for ident, count in sorted(merged.items()):
        kind, name, line, _, comment = ident
        if kind not in FIGURES or not name.startswith("rtl/"):
            continue
        text = " ".join(source_line(cache, name, line).split())
        rule = next((r for r in rules if fnmatch.fnmatch(name, r["file"]) and
                     (r["text"] == "*" or r["text"] in text)), None)
        if rule:
            rule["used"] += 1
            if rule["text"] != "*":
                excluded += 1
            continue
        totals[kind][1] += 1
        if count:
            totals[kind][0] += 1
        else:
            missed[kind].append(f"{name}:{line} {comment} | {text.strip()}")

    # Count the same points per instance, as verilator_coverage does
    instance_totals = {kind: [0, 0] for kind in FIGURES}
    for key, count in points.items():
        fields = parse_key(key)
        kind = fields.get("page", "").split("/", 1)[0].removeprefix("v_")
        name = fields.get("f", "")
        if kind not in FIGURES or not name.startswith("rtl/"):
            continue
        text = " ".join(source_line(cache, name, int(fields.get("l", "0") or 0)).split())
        if any(fnmatch.fnmatch(name, r["file"]) and (r["text"] == "*" or r["text"] in text)
               for r in rules):
            continue
        instance_totals[kind][1] += 1
        instance_totals[kind][0] += bool(count)

    # Collect the cover points by module and label
    covers = defaultdict(int)
    cover_runs = defaultdict(set)
    for key, runs in hitters.items():
        fields = parse_key(key)
        if fields.get("page", "").startswith("v_user"):
            cover_runs[cover_name(fields)] |= runs
    for key, count in points.items():
        fields = parse_key(key)
        if fields.get("page", "").startswith("v_user"):
            covers[cover_name(fields)] += count

    failed = False
    with open(args.out, "w", encoding="utf-8") as out:
        def say(text=""):
            print(text)
            out.write(text + "\n")

        for kind in FIGURES:
            hit, total = totals[kind]
            if total == 0:
                say(f"coverage: FAIL no {kind} points of the design in the data")
                failed = True
                continue
            figure = 100.0 * hit / total
            verdict = "ok" if figure >= TARGET else "FAIL"
            say(f"{kind:7s}: {figure:5.1f} % ({hit}/{total}), target {TARGET:.0f} %, {verdict}")
            failed |= figure < TARGET
        say(f"excluded: {excluded} points by exclusion rules")
        for kind in FIGURES:
            hit, total = instance_totals[kind]
            if total:
                say(f"{kind} counted per instance, for information: "
                    f"{100.0 * hit / total:.1f} % ({hit}/{total})")
        for rule in rules:
            if rule["text"] != "*" and rule["used"] == 0:
                say(f"coverage: FAIL exclusion matches no point: {rule['file']} {rule['text']}")
                failed = True

        if not covers:
            say("coverage: FAIL no cover points in the data")
            failed = True
        unhit = [name for name, count in sorted(covers.items()) if count == 0]
        say(f"cover   : {len(covers) - len(unhit)} of {len(covers)} cover points hit")
        for name in unhit:
            if name in known:
                say(f"known uncovered: {name} ({known[name]})")
            else:
                say(f"coverage: FAIL cover point never hit: {name}")
                failed = True
        for name in sorted(known):
            if name not in covers:
                say(f"coverage: FAIL known uncovered point {name} does not exist")
                failed = True
            elif covers[name]:
                say(f"note: {name} is hit and can leave the known uncovered points")
        out.write("\nCover points and their hits\n")
        for name, count in sorted(covers.items()):
            runs = " ".join(sorted(cover_runs[name]))
            out.write(f"  {count:10d}  {name}  {runs}\n")
        for kind in FIGURES:
            out.write(f"\nMissed {kind} points\n")
            for entry in missed[kind]:
                out.write("  " + entry + "\n")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
