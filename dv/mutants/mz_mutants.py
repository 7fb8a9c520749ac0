#!/usr/bin/env python3
"""RTL mutant table"""

import argparse
import hashlib
import os
import re
import shlex
import shutil
import subprocess
import sys
import tempfile
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.tsv"
EQUIVALENT = ROOT / "dv" / "mutants" / "equivalent.tsv"
PLANTED = ROOT / "dv" / "mutants" / "planted.tsv"
PLANTED_COLUMNS = ["id", "proof", "file", "old", "new", "reason"]
PROOFS = ROOT / "dv" / "mutants" / "proofs"
SLOT = ROOT / "dv" / "mz_slot.sh"
# The echo canceller's miters need about 670 s of wall-clock time on a loaded
# machine, so they get twice that before a proof counts as failed
PROOF_TIMEOUT = 3600
TEST_LISTS = [ROOT / "dv" / "tests" / "tests.list"] + sorted(ROOT.glob("dv/unit/*/tests.list"))
WORK = ROOT / "build" / "mutants"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "kind", "test"]
MAX_WAIVERS = 2
TITLE = ("Deliberate test bugs: each row is applied to a copy of the RTL "
         "under build/mutants, never to the product")

DECLARATION_WORDS = {
    "module", "endmodule", "package", "endpackage", "import", "export",
    "typedef", "localparam", "parameter", "input", "output", "inout",
    "logic", "wire", "reg", "bit", "byte", "int", "integer", "genvar",
    "function", "endfunction", "task", "endtask", "begin", "end", "else",
    "always_ff", "always_comb", "always_latch", "always", "initial",
    "generate", "endgenerate", "endcase", "default", "struct", "enum",
    "union", "automatic", "assert", "assume", "cover", "bind", "`include",
    "`define", "`ifdef", "`ifndef", "`else", "`endif",
}
STATEMENT_WORDS = {
    "if", "else", "end", "begin", "case", "unique", "priority", "for",
    "assign", "return", "unique0",
}
CONTROL_NAMES = re.compile(
    r"\b\w*(valid|ready|_en\b|_en_|enable|state|cnt|count|ptr|slot|rst|"
    r"start|done|busy|full|empty|ack|req|sel|last|first|mode|commit|pend|"
    r"strobe|owed|level|index|idx)\w*", re.IGNORECASE)
RESET_IF = re.compile(r"\bif \(\s*[!~]\s*\w*rst\w*\s*\)")


# Source text helpers

def split_comment(text):
    """Code and trailing comment of one line."""
    position = text.find("//")
    if position < 0:
        return text, ""
    return text[:position], text[position:]


def depth_at(code, position, opening, closing):
    return code.count(opening, 0, position) - code.count(closing, 0, position)


def matching_paren(code, start):
    """Index of the parenthesis that closes the one at start, or -1."""
    depth = 0
    for index in range(start, len(code)):
        if code[index] == "(":
            depth += 1
        elif code[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


def replace_span(code, start, end, text):
    return code[:start] + text + code[end:]


# Fault operators, in their fixed order

def swap_add_sub(code, context):
    match = re.search(r" ([+-]) ", code)
    if not match:
        return None
    swapped = "-" if match.group(1) == "+" else "+"
    return replace_span(code, match.start(1), match.end(1), swapped)


FLIPPED = {"==": "!=", "!=": "==", "<": ">=", ">=": "<", ">": "<=", "<=": ">"}


def flip_compare(code, context):
    for match in re.finditer(r"(?<![=!<>])(==|!=)(?!=)| (<=|>=|<|>) ", code):
        operator = match.group(1) or match.group(2)
        start = match.start(1) if match.group(1) else match.start(2)
        # A <= outside parentheses is a nonblocking assignment
        if operator == "<=" and depth_at(code, start, "(", ")") <= 0:
            continue
        return replace_span(code, start, start + len(operator), FLIPPED[operator])
    return None


def invert_condition(code, context):
    match = re.search(r"\bif \(", code)
    if not match:
        return None
    opening = match.end() - 1
    closing = matching_paren(code, opening)
    if closing < 0:
        return None
    condition = code[opening + 1:closing]
    return replace_span(code, opening + 1, closing, "!(" + condition + ")")


SIZED = re.compile(r"\b(\d+)'([sS]?)([dDhHbB])([0-9a-fA-F_]+)\b")
PLAIN = re.compile(r"(?<![\w'.])(\d+)(?![\w'.]|\s*\{)")
CONSTANT = re.compile(r"(?<![\w:'.])((?:[a-z_]\w*::)?[A-Z][A-Z0-9_]*)\b(?!\s*[('\[]|::)")
BASES = {"d": 10, "h": 16, "b": 2}


def format_sized(width, signed, base, value, like):
    """Sized literal of value, with the digit count and case of like."""
    digits = {10: str(value), 16: format(value, "x"), 2: format(value, "b")}[BASES[base.lower()]]
    digits = digits.zfill(len(like.replace("_", "")))
    if like.isupper():
        digits = digits.upper()
    return f"{width}'{signed}{base}{digits}"


def off_by_one(code, context):
    for match in SIZED.finditer(code):
        if depth_at(code, match.start(), "[", "]") > 0:
            continue
        width, signed, base, digits = match.groups()
        value = int(digits.replace("_", ""), BASES[base.lower()])
        value = value + 1 if value + 1 < (1 << int(width)) else value - 1
        return replace_span(code, match.start(), match.end(),
                            format_sized(width, signed, base, value, digits))
    for match in PLAIN.finditer(code):
        if depth_at(code, match.start(), "[", "]") > 0:
            continue
        if depth_at(code, match.start(), "{", "}") > 0:
            continue
        return replace_span(code, match.start(), match.end(), str(int(match.group(1)) + 1))
    # Named constants only beside an arithmetic or comparison operator
    for match in CONSTANT.finditer(code):
        if depth_at(code, match.start(), "[", "]") > 0:
            continue
        before = code[:match.start()].rstrip()
        after = code[match.end():].lstrip()
        if before.endswith("<=") and depth_at(code, match.start(), "(", ")") <= 0:
            continue
        if re.search(r"(==|!=|<=|>=|<|>|\+|-)$", before) or re.match(r"(==|!=|<=|>=|<|>|\+|-)\s", after):
            return replace_span(code, match.start(), match.end(), f"({match.group(1)} + 1)")
    return None


def swap_bit_index(code, context):
    match = re.search(r"\[(\d+)\]", code)
    if match:
        return replace_span(code, match.start(1), match.end(1), str(int(match.group(1)) ^ 1))
    match = re.search(r"\[(\d+):(\d+)\]", code)
    if match:
        high, low = int(match.group(1)), int(match.group(2))
        step = -1 if low > 0 else 1
        return replace_span(code, match.start(), match.end(), f"[{high + step}:{low + step}]")
    match = re.search(r"\[([A-Za-z_][\w:]*)\s*-\s*1\]", code)
    if match:
        return replace_span(code, match.start(), match.end(), f"[{match.group(1)} - 2]")
    return None


def drop_enable(code, context):
    match = re.search(r"\bif \(([A-Za-z_][\w.]*(?:\[[^\]]*\])*)\)", code)
    if not match or "rst" in match.group(1):
        return None
    return replace_span(code, match.start(1), match.end(1), "1'b1")


def change_reset_value(code, context):
    if not context["in_reset"]:
        return None
    assignment = code.find("<=")
    if assignment < 0:
        return None
    tail = code[assignment:]
    match = re.search(r"'([01])\b", tail)
    sized = SIZED.search(tail)
    if sized and (not match or sized.start() < match.start()):
        width, signed, base, digits = sized.groups()
        value = int(digits.replace("_", ""), BASES[base.lower()]) ^ 1
        return code[:assignment] + replace_span(tail, sized.start(), sized.end(),
                                                format_sized(width, signed, base, value, digits))
    if match:
        flipped = "1" if match.group(1) == "0" else "0"
        return code[:assignment] + replace_span(tail, match.start(1), match.end(1), flipped)
    return None


OPERATORS = [
    ("add_sub", swap_add_sub),
    ("compare", flip_compare),
    ("condition", invert_condition),
    ("constant", off_by_one),
    ("bit_index", swap_bit_index),
    ("enable", drop_enable),
    ("reset_value", change_reset_value),
]
CONTROL_OPERATORS = {"condition", "enable", "reset_value"}


# Candidate lines

def is_declaration(code):
    stripped = code.strip()
    words = stripped.split()
    first = re.match(r"[`\w]+", stripped)
    first = first.group(0) if first else ""
    if first in DECLARATION_WORDS and not re.match(r"(end|else)\b.*\bif \(", stripped):
        return True
    if stripped[0] in ".()#;,{}":
        return True
    if first in STATEMENT_WORDS:
        return False
    # Declarations (type name;) and instances (module #( or module u_name ()
    if re.match(r"[A-Za-z_][\w:]*(\s*\[[^\]]*\])*\s+[A-Za-z_]\w*(\s*\[[^\]]*\])*"
                r"(\s*,\s*[A-Za-z_]\w*)*\s*[;,]?$", stripped):
        return True
    if re.match(r"[A-Za-z_][\w:]*\s*(#\s*\(|[A-Za-z_]\w*\s*\()", stripped) and "=" not in stripped:
        return True
    return len(words) == 1 and not stripped.endswith(";")


def candidate_lines(path):
    """Line number, text and context of each line that may take a fault."""
    lines = path.read_text().splitlines()
    in_block = False
    type_depth = 0
    reset_indent = None
    for number, text in enumerate(lines, start=1):
        indent = len(text) - len(text.lstrip())
        code, _ = split_comment(text)
        if in_block:
            if "*/" in code:
                in_block = False
            continue
        if "/*" in code:
            in_block = "*/" not in code[code.index("/*"):]
            continue
        stripped = code.strip()
        if not stripped:
            continue

        # Track typedef bodies and reset branches
        if type_depth or re.match(r"typedef\b", stripped):
            type_depth += stripped.count("{") - stripped.count("}")
            continue
        if reset_indent is not None and indent <= reset_indent:
            reset_indent = None
        in_reset = reset_indent is not None and indent > reset_indent
        if RESET_IF.search(stripped):
            reset_indent = indent
            continue

        # Tie-offs of unread signals only quiet lint, so a fault there changes nothing
        if "\t" in text or "$" in code or is_declaration(code) or re.match(r"assign unused", stripped):
            continue
        yield number, text, {"in_reset": in_reset}


def applicable(code, context):
    faults = []
    for name, operator in OPERATORS:
        mutated = operator(code, context)
        if mutated is not None and mutated != code:
            faults.append((name, mutated))
    return faults


def line_kind(code, operator):
    if operator in CONTROL_OPERATORS or re.search(r"\b(if|case)\b|\?", code):
        return "control"
    return "control" if CONTROL_NAMES.search(code) else "data"


# Table, waivers and test list

def read_table():
    rows = []
    if not TABLE.exists():
        return rows
    for number, text in enumerate(TABLE.read_text().splitlines(), start=1):
        if not text.strip() or text.startswith("#") or text.startswith("id\t"):
            continue
        fields = text.split("\t")
        if len(fields) != len(COLUMNS):
            sys.exit(f"mutants: {TABLE.name} line {number} has {len(fields)} columns, "
                     f"not {len(COLUMNS)}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def read_waivers():
    waivers = {}
    if not WAIVERS.exists():
        return waivers
    for text in WAIVERS.read_text().splitlines():
        if not text.strip() or text.startswith("#"):
            continue
        ident, _, reason = text.partition("\t")
        if not reason.strip():
            sys.exit(f"mutants: waiver of {ident} gives no reason")
        waivers[ident.strip()] = reason.strip()
    if len(waivers) > MAX_WAIVERS:
        sys.exit(f"mutants: {len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
    return waivers


def read_equivalent():
    """Proof file and reason of each row that a proof shows equivalent."""
    proofs = {}
    if not EQUIVALENT.exists():
        return proofs
    for number, text in enumerate(EQUIVALENT.read_text().splitlines(), start=1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if len(fields) != 3 or not all(field.strip() for field in fields):
            sys.exit(f"mutants: {EQUIVALENT.name} line {number} needs an id, a proof and a reason")
        proofs[fields[0].strip()] = (fields[1].strip(), fields[2].strip())
    return proofs


def read_planted():
    """Faults that change the function, one per miter, that each proof must catch."""
    rows = []
    if not PLANTED.exists():
        return rows
    for number, text in enumerate(PLANTED.read_text().splitlines(), start=1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if len(fields) != len(PLANTED_COLUMNS) or not all(field.strip() for field in fields):
            sys.exit(f"mutants: {PLANTED.name} line {number} needs {len(PLANTED_COLUMNS)} fields")
        rows.append(dict(zip(PLANTED_COLUMNS, (field.strip() for field in fields))))
    return rows


def read_tests(lists):
    """Seed and plusargs of the first line of each test name in the lists."""
    tests = {}
    for path in lists:
        for text in path.read_text().splitlines():
            words = text.split("#", 1)[0].split()
            if len(words) >= 2 and words[0] not in tests:
                tests[words[0]] = words[1:]
    return tests


def read_benches(path):
    """Test name to the bench settings and the test's seed and plusargs."""
    tests = {}
    for text in Path(path).read_text().splitlines():
        test_list, _, settings = text.partition("|")
        environment = dict(word.split("=", 1) for word in shlex.split(settings))
        for name, words in read_tests([ROOT / test_list]).items():
            tests.setdefault(name, (environment, words))
    return tests


# Drawing

def seeded_bytes(seed, size):
    stream = bytearray()
    counter = 0
    while len(stream) < size:
        stream += hashlib.sha256(f"{seed}:{counter}".encode()).digest()
        counter += 1
    return bytes(stream[:size])


def shuffled(items, seed):
    """Items in the order that shuf gives with a random source drawn from seed."""
    with tempfile.NamedTemporaryFile() as source:
        source.write(seeded_bytes(seed, 64 * len(items) + 4096))
        source.flush()
        result = subprocess.run(["shuf", "--random-source=" + source.name],
                                input="\n".join(items) + "\n", capture_output=True,
                                text=True, check=True)
    return result.stdout.splitlines()


def draw(arguments):
    unit_dir = ROOT / "rtl" / arguments.unit
    files = []
    if unit_dir.is_dir() and unit_dir.name != "checkers" and unit_dir.parent == ROOT / "rtl":
        files = sorted(unit_dir.rglob("*.sv"))
    excluded = {os.path.normpath(name) for name in arguments.exclude or []}
    unknown = excluded - {path.relative_to(ROOT).as_posix() for path in files}
    if unknown:
        sys.exit(f"mutants: {' '.join(sorted(unknown))} not in rtl/{arguments.unit}")
    files = [path for path in files if path.relative_to(ROOT).as_posix() not in excluded]
    if not files:
        sys.exit(f"mutants: no RTL files under rtl/{arguments.unit}")
    tests = read_tests([path for path in TEST_LISTS if path.exists()])
    test = arguments.test
    if test is None:
        test = next((name for name in tests if name.startswith(arguments.unit + "_")), None)
        if test is None:
            sys.exit(f"mutants: no test named {arguments.unit}_* in the test list, give --test")
    elif tests and test not in tests:
        sys.exit(f"mutants: test {test} is not in the test list")

    # List the candidate lines not yet in the table
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    candidates = {}
    for path in files:
        relative = path.relative_to(ROOT).as_posix()
        for number, text, context in candidate_lines(path):
            if (relative, str(number)) not in taken:
                candidates[f"{relative}:{number}"] = (text, context)
    print(f"mutants: {len(candidates)} candidate lines in rtl/{arguments.unit}")

    # Take lines in shuf's order, skipping those that no operator fits
    next_id = max((int(row["id"].lstrip("m")) for row in rows), default=0) + 1
    drawn = []
    for key in shuffled(list(candidates), arguments.seed):
        if len(drawn) == arguments.count:
            break
        text, context = candidates[key]
        code, comment = split_comment(text)
        faults = applicable(code, context)
        if not faults:
            continue
        digest = hashlib.sha256(f"{arguments.seed}:{key}".encode()).digest()
        operator, mutated = faults[digest[0] % len(faults)]
        kind = line_kind(code, operator)
        if arguments.kind and kind != arguments.kind:
            continue
        relative, number = key.rsplit(":", 1)
        drawn.append({
            "id": f"m{next_id:03d}", "unit": arguments.unit, "file": relative,
            "line": number, "old": text.strip(), "new": (mutated + comment).strip(),
            "kind": kind, "test": test,
        })
        next_id += 1
    if len(drawn) < arguments.count:
        sys.exit(f"mutants: only {len(drawn)} of {arguments.count} lines could take a fault")

    # Append the rows, never rewriting those already there
    existing = TABLE.read_text() if TABLE.exists() else ""
    with TABLE.open("a") as table:
        if not existing:
            table.write(f"# {TITLE}\n" + "\t".join(COLUMNS) + "\n")
        elif not existing.endswith("\n"):
            table.write("\n")
        for row in drawn:
            table.write("\t".join(row[column] for column in COLUMNS) + "\n")
            print(f"{row['id']} {row['kind']:7} {row['file']}:{row['line']}")
            print(f"    - {row['old']}\n    + {row['new']}")
    print(f"mutants: appended {len(drawn)} rows to {TABLE.relative_to(ROOT)}")


# Running

def run_test(runner, folder, log_folder, words, environment):
    """Result word and line of the runner for one test, run in folder."""
    command = [str(SLOT), str(runner), str(log_folder)] + words
    output = subprocess.run(command, cwd=folder, env=environment, capture_output=True,
                            text=True, check=False).stdout.strip()
    return (output.split()[0] if output else "NORESULT"), output


def copy_tree(destination):
    """Copy the source folders. Tools leave scratch files and hidden folders at the top, which stay."""
    shutil.rmtree(destination, ignore_errors=True)
    destination.mkdir(parents=True)
    for folder in ROOT.iterdir():
        if folder.is_dir() and not folder.is_symlink() and not folder.name.startswith(".") \
                and folder.name != "build":
            shutil.copytree(folder, destination / folder.name, symlinks=True)


def listed_sources(file_lists):
    """Source paths named by the file lists, following -f and -F."""
    sources = set()
    pending = list(file_lists)
    while pending:
        path = ROOT / pending.pop()
        if not path.is_file():
            continue
        words = []
        for text in path.read_text().splitlines():
            words += re.split(r"//|#", text, maxsplit=1)[0].split()
        for index, word in enumerate(words):
            if index and words[index - 1] in ("-f", "-F"):
                nested = Path(word) if words[index - 1] == "-f" else \
                    (path.parent / word).relative_to(ROOT)
                pending.append(str(nested))
            elif not word.startswith(("-", "+")):
                sources.add(os.path.normpath(word))
    return sources


def mutated_lines(row, path):
    """Lines of path with the row applied, or None when its line is gone."""
    number = int(row.get("line") or 0)
    lines = path.read_text().splitlines(keepends=True) if path.is_file() else []
    if not 1 <= number <= len(lines) or lines[number - 1].strip() != row["old"]:
        # Follow a line that edits above it have moved, when it is unique in its file
        places = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
        if len(places) != 1:
            return None
        number = places[0]
    text = lines[number - 1]
    lines[number - 1] = text[:len(text) - len(text.lstrip())] + row["new"] + "\n"
    return lines


def run_proof(row, proof):
    """Exit code, verdict and log of the proof run on a renamed copy with the row applied,
    or None and the reason when it cannot run."""
    source = ROOT / row["file"]
    script = PROOFS / proof
    if not script.is_file():
        return None, "proof missing", str(script.relative_to(ROOT))
    lines = mutated_lines(row, source)
    if lines is None:
        return None, "line gone", ""

    # Give the mutated copy its own module name, so that both copies elaborate together
    text, renamed = re.subn(r"^(\s*module\s+)(\w+)", r"\1\2_mutant", "".join(lines), count=1,
                            flags=re.MULTILINE)
    if not renamed:
        return None, "proof failed", f"no module in {row['file']}"
    module = re.search(r"^\s*module\s+(\w+)", text, flags=re.MULTILINE).group(1)
    folder = WORK / "proofs" / row["id"]
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    (folder / f"{module}.sv").write_text(text)

    # Run the prover in a slot of the job pool, with the time limit counted from
    # its start, and take only an explicit PASS
    work = folder / "work"
    log = folder / "sby.log"
    command = [str(SLOT), "timeout", "-k", "10", str(PROOF_TIMEOUT),
               "sby", "-f", "-d", str(work), str(script)]
    with log.open("w") as output:
        status = subprocess.run(command, cwd=PROOFS, stdout=output, stderr=subprocess.STDOUT,
                                check=False).returncode
    if status == 127:
        return None, "proof failed", "sby is not on PATH"
    if status in (124, 137):
        return None, "proof failed", f"timed out after {PROOF_TIMEOUT} s, see {log.relative_to(ROOT)}"
    status_file = work / "status"
    verdict = status_file.read_text().split()[0] if status_file.is_file() and \
        status_file.read_text().split() else "NONE"
    return status, verdict, str(log.relative_to(ROOT))


def prove_mutant(row, proof):
    """Result of the equivalence proof of one row."""
    status, verdict, detail = run_proof(row, proof)
    if status is None:
        return verdict, detail
    if status == 0 and verdict == "PASS":
        return "equivalent (proved)", f"{proof} PASS"
    return "proof failed", f"{proof} exit {status}, status {verdict}, see {detail}"


def catch_planted(row):
    """Result of a proof on a fault that changes the function, which it must refute."""
    status, verdict, detail = run_proof(row, row["proof"])
    if status is None:
        return verdict, detail
    # The prover exits with 2 on a counterexample
    if status == 2 and verdict == "FAIL":
        return "caught", f"{row['proof']} FAIL, counterexample in {detail}"
    return "not caught", f"{row['proof']} exit {status}, status {verdict}, see {detail}"


def run_mutant(row, runner, tests):
    settings = tests[row["test"]][0]
    if os.path.normpath(row["file"]) not in listed_sources(shlex.split(settings["TB_FILELISTS"])):
        return "file not in the test's bench", ""
    destination = WORK / row["id"]
    copy_tree(destination)

    # Apply the one-line change where the old text still stands, inside the copy's rtl/ alone
    target = (destination / row["file"]).resolve()
    if (destination / "rtl").resolve() not in target.parents:
        shutil.rmtree(destination)
        return "not in rtl/", ""
    lines = mutated_lines(row, target)
    if lines is None:
        shutil.rmtree(destination)
        return "line gone", ""
    target.write_text("".join(lines))

    # Build, then run the named test. No compiled image is kept, since every copy differs.
    settings, words = tests[row["test"]]
    environment = {**os.environ, **settings, "SIM_CACHE": ""}
    log_folder = WORK / "logs" / row["id"]
    result, detail = run_test(runner, destination, log_folder, ["--build"], environment)
    if result != "BUILT":
        return "not built", detail
    result, detail = run_test(runner, destination, log_folder, [row["test"]] + words, environment)
    if result == "PASS":
        return "survived", detail
    if result == "FAIL":
        shutil.rmtree(destination)
        return "killed", detail
    return "timeout" if result == "TIMEOUT" else "no result", detail


def run(arguments):
    rows = [row for row in read_table() if not arguments.unit or row["unit"] in arguments.unit]
    waivers = read_waivers()
    proofs = read_equivalent()
    tests = read_benches(arguments.benches)
    runner = (ROOT / arguments.runner).resolve()
    print(TITLE)
    if not rows:
        print("mutants: the table has no rows to run")
        print("0 passed, 0 failed")
        return 0
    WORK.mkdir(parents=True, exist_ok=True)
    results = {}

    proved = [row for row in rows if row["id"] in proofs]
    simulated = [row for row in rows if row["id"] not in proofs]
    for row in simulated:
        if row["test"] not in tests:
            results[row["id"]] = ("unknown test", "")
    names = sorted({row["test"] for row in simulated if row["test"] in tests})
    print(f"mutants: {len(proved)} proofs, then baseline runs of {len(names)} tests and "
          f"{len(simulated)} mutants, on {arguments.jobs} cores")
    with ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        # Start the proofs first, since they take longest
        futures = {pool.submit(prove_mutant, row, proofs[row["id"]][0]): row for row in proved}

        # Each named test must pass on the unchanged RTL before its rows run
        baseline = {pool.submit(run_test, runner, ROOT, WORK / "logs" / "baseline",
                                [name] + tests[name][1], {**os.environ, **tests[name][0]}): name
                    for name in names}
        for future in as_completed(baseline):
            name = baseline[future]
            result, detail = future.result()
            print(f"baseline {name}: {detail}", flush=True)
            for row in simulated:
                if row["test"] != name:
                    continue
                if result == "PASS":
                    futures[pool.submit(run_mutant, row, runner, tests)] = row
                else:
                    results[row["id"]] = ("test fails unchanged", "")

        for future in as_completed(futures):
            row = futures[future]
            results[row["id"]] = future.result()
            print(f"{results[row['id']][0]:9} {row['id']} {row['file']}:{row['line']} "
                  f"{row['test']} {results[row['id']][1] if row['id'] in proofs else ''}".rstrip(), flush=True)

    # Table of results and counts
    passed = failed = 0
    uncounted = []
    print(f"\n{TITLE}")
    print(f"{'id':6} {'unit':6} {'kind':8} {'place':36} {'test':24} result")
    for row in rows:
        result = results[row["id"]][0]
        if result in ("killed", "equivalent (proved)"):
            passed += 1
        elif result in ("line gone", "not built"):
            uncounted.append(row["id"])
        elif row["id"] in waivers:
            result += f" (waived: {waivers[row['id']]})"
        else:
            failed += 1
        place = f"{row['file']}:{row['line']}"
        print(f"{row['id']:6} {row['unit']:6} {row['kind']:8} {place:36} {row['test']:24} {result}")
    if uncounted:
        print(f"not counted, to be taken out of the table: {' '.join(uncounted)}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


def prove(arguments):
    """Run the equivalence proofs alone, then the planted faults that each miter must catch."""
    rows = {row["id"]: row for row in read_table()}
    proofs = read_equivalent()
    planted = read_planted() if arguments.planted else []
    print(f"mutants: {len(proofs)} equivalence proofs, {len(planted)} planted faults")
    passed = failed = 0
    for ident, (proof, reason) in proofs.items():
        if ident not in rows:
            result, detail = "not in the table", ""
        else:
            print(f"proving {ident} with {proof}")
            result, detail = prove_mutant(rows[ident], proof)
        if result == "equivalent (proved)":
            passed += 1
        else:
            failed += 1
        print(f"{result:9} {ident} {detail}".rstrip())

    # Each planted fault runs in its proof's own folder, so they run one at a time
    for row in planted:
        print(f"planting a fault in {row['file']} for {row['proof']}")
        result, detail = catch_planted(row)
        if result == "caught":
            passed += 1
        else:
            failed += 1
        print(f"{result:9} {row['id']} {detail}".rstrip())
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


def main():
    parser = argparse.ArgumentParser(description=TITLE)
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="append rows drawn with shuf")
    draw_parser.add_argument("--unit", required=True, help="folder under rtl/")
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--seed", type=int, required=True)
    draw_parser.add_argument("--kind", choices=["control", "data"])
    draw_parser.add_argument("--test", help="test that should catch the faults")
    draw_parser.add_argument("--exclude", action="append",
                             help="file of the unit whose lines are not drawn")
    run_parser = commands.add_parser("run", help="run every row against its test")
    run_parser.add_argument("--runner", required=True, help="script that runs one test")
    run_parser.add_argument("--benches", required=True,
                            help="lines of a test list, a bar and the bench's settings")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count())
    run_parser.add_argument("--unit", action="append", help="only rows of this unit")
    prove_parser = commands.add_parser("prove", help="run the equivalence proofs of equivalent.tsv")
    prove_parser.add_argument("--planted", action="store_true",
                              help="also check that each proof refutes its fault in planted.tsv")
    arguments = parser.parse_args()
    sys.stdout.reconfigure(line_buffering=True)
    if arguments.command == "draw":
        draw(arguments)
        return 0
    if arguments.command == "prove":
        return prove(arguments)
    return run(arguments)


if __name__ == "__main__":
    sys.exit(main())
