#!/usr/bin/env python3
# Count of test runs with known failures

import argparse
import re
import sys
from pathlib import Path

CHECK = r"[a-z][a-z0-9_]*(?:\.[ms][0-9]*)?"
TAG = re.compile(r"\[(" + CHECK + r")\]")


def read_known(path):
    known = {}
    problems = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        fields = line.split("#", 1)[0].split(None, 2)
        if not fields:
            continue
        if len(fields) < 3:
            problems.append(f"line {number} needs a test, its checks and a reason")
            continue
        name, checks = fields[0], fields[1].split(",")
        bad = [check for check in checks if not re.fullmatch(CHECK, check)]
        if bad:
            problems.append(f"line {number}: {', '.join(bad)} is no check name")
        elif name in known:
            problems.append(f"line {number}: {name} is listed twice")
        else:
            known[name] = checks
    return known, problems


def listed(tag, checks):
    """Whether tag is a listed check of every end, of one chip's ends (payload.s) or of one end."""
    base, _, end = tag.partition(".")
    for check in checks:
        check_base, _, check_end = check.partition(".")
        if check_base != base:
            continue
        if not check_end or check_end == end or (check_end in "ms" and end[:1] == check_end):
            return True
    return False


def error_lines(label, log_dirs):
    found = [d / f"{label}.errors" for d in log_dirs if (d / f"{label}.errors").is_file()]
    if len(found) != 1:
        return None, f"{len(found)} error files named {label}.errors"
    return [line for line in found[0].read_text().splitlines() if line.strip()], None


def judge(name, label, reason, checks, log_dirs):
    """Return the checks that failed, or None and why the run is not a known failure."""
    end = re.fullmatch(r"TEST FAILED: " + re.escape(name) + r" \(([0-9]+) errors\)", reason)
    if not end:
        return None, "the run did not end with the testbench's failure line"
    count = int(end.group(1))
    if count == 0:
        return None, "the failure line counts no error"
    lines, problem = error_lines(label, log_dirs)
    if problem:
        return None, problem
    if len(lines) != count:
        return None, f"{len(lines)} error lines for the {count} errors that the testbench counted"
    failed = {}
    for line in lines:
        tag = TAG.search(line)
        if not tag or not listed(tag.group(1), checks):
            return None, f"this error is outside the listed checks: {line.strip()}"
        failed[tag.group(1)] = failed.get(tag.group(1), 0) + 1
    return failed, None


def main():
    parser = argparse.ArgumentParser(description="Count the results of test runs.")
    parser.add_argument("--known", help="known failures: test, checks, reason")
    parser.add_argument("--prefix", default="", help="text ahead of every line")
    parser.add_argument("runs", help="file with one line per run started")
    parser.add_argument("results", help="file with one result line per run")
    parser.add_argument("logs", nargs="*", help="folders with each run's LABEL.errors")
    args = parser.parse_args()

    def say(text):
        print(args.prefix + text, flush=True)

    # Read the list, the runs and their results
    known, problems = read_known(args.known) if args.known else ({}, [])
    for problem in problems:
        say(f"failed: known failures {problem}")
    runs = len(Path(args.runs).read_text().splitlines())
    log_dirs = [Path(d) for d in args.logs]
    passed = failed = known_failed = 0

    # Judge every result line
    for line in Path(args.results).read_text().splitlines():
        fields = line.split(None, 2)
        if not fields:
            continue
        label = fields[1] if len(fields) > 1 else ""
        reason = fields[2] if len(fields) > 2 else ""
        name = label.split(".", 1)[0]
        if fields[0] == "PASS":
            passed += 1
            if name in known:
                say(f"note: {label} passes and can leave the known failures")
            continue
        if name not in known:
            failed += 1
            say(f"failed: {line}")
            continue
        checks, why = judge(name, label, reason, known[name], log_dirs)
        if checks is None:
            failed += 1
            say(f"failed: {line}")
            say(f"failed: {label} is listed, but {why}")
            continue
        known_failed += 1
        errors = {}
        for tag, count in checks.items():
            base = tag.split(".")[0]
            errors[base] = errors.get(base, 0) + count
        counts = ", ".join(f"{count} in {base}" for base, count in sorted(errors.items()))
        say(f"known failure: {label}, errors only in listed checks ({counts})")
        for check in known[name]:
            if not any(listed(tag, [check]) for tag in checks):
                say(f"note: {label} passes its listed check {check}")

    # Close with the count
    missing = runs - passed - failed - known_failed
    if missing > 0:
        say(f"failed: {missing} runs left no result")
        failed += missing
    if problems:
        failed += 1
    if runs == 0:
        say("failed: no runs")
    if known_failed:
        say(f"{known_failed} known failures")
    say(f"{passed} passed, {failed} failed")
    return 1 if failed or runs == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
