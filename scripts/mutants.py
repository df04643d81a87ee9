#!/usr/bin/env python3
"""Draw one-line RTL mutants and run each against the test that should catch it.

  mutants.py draw --unit NAME --files GLOB [--lines LIST] --count N --test TEST --seed S
  mutants.py run [--id ID ...] [--jobs N] [--beside DIR]
  mutants.py relocate

Every row is a deliberate test bug: run applies it to a copy of the tree and
never to rtl/ itself.

draw picks lines with shuf, seeded, so the same arguments on the same table
give the same rows. Half the lines (rounded up) are control lines:

  * a line inside an always block that assigns a signal whose name ends in
    _state_reg or _next, or
  * a line with if, case, for or ?:, or with a name containing valid, ready,
    full, empty or count.

Every other line with an operator below is a data line. --lines (numbers
and ranges such as "120-140 395") keeps only those lines of the files. Blank lines,
comments, declarations without an assignment, preprocessor lines, port
connections and the `ifdef SYNTHESIS side of a file are never drawn, nor is
a line already in the table. Each line's fault is picked, with a generator
seeded from the seed, file and line, from the operators that apply to it.

The table (tab separated: id, unit, file, line, old text, new text, test)
only grows. draw writes its own arguments as a comment line above the rows
it adds, so the table says how each row was drawn. run applies each row to a copy of the tree in build/mutants/ID,
runs its test there on a bench built for coverage, as in make coverage, and
classifies it:

  KILLED       the test failed its checks or its cycle watchdog
  SURVIVED     the test passed
  BUILD-ERROR  the bench did not build, or its simulator could not be started
  TIMEOUT      the wall clock ran out
  LINE-GONE    the old text is no longer on that line
  NO-BASELINE  the test fails or is missing on the unchanged tree

Only KILLED counts. Any other result fails the run unless the row is listed
in the waiver file (id, reason), which may hold at most two rows.

The baseline runs the tests on an unchanged copy first, which also fills the
compiler cache for the copies. With --beside DIR it comes instead from a
coverage test run of this tree that writes its results to DIR and starts at
the same time (make ci). Only results written after this run started count,
and a row starts once its test has a result. A test without a result when
that run has written its summary has no baseline.

relocate follows edits of the RTL: a row whose old text has moved to another
line of its file gets that line's number (the nearest one if the text occurs
more than once). A row whose old text is nowhere in its file is printed as
gone and left for the table's owner to remove. Lines starting with # in the
table are comments.
"""

import argparse
import concurrent.futures
import glob
import hashlib
import os
import random
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = "dv/mutants/mutants.tsv"
WAIVERS = "dv/mutants/waivers.tsv"
# make passes its BUILD folder in the environment
WORK = os.path.join(os.environ.get("BUILD") or "build", "mutants")
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test"]
TREE = ["Makefile", "rtl", "dv", "formal", "scripts", "include"]
MAX_WAIVERS = 2

# Line classes

SKIPPED_START = re.compile(
    r"^(input|output|inout|reg|integer|genvar|localparam|parameter|module|endmodule|"
    r"function|endfunction|task|endtask|generate|endgenerate|initial|begin|end|endcase|"
    r"default\s*:\s*;|`|\.|\(\*|\)|else\s*$|else\s+begin)")
WIRE_ASSIGNMENT = re.compile(r"^wire\b.*[^=!<>]=[^=]")
ASSIGNMENT = re.compile(
    r"^(?P<head>\s*(?:assign\s+|wire\s+(?:\[[^\]]*\]\s*)?)?"
    r"[A-Za-z_]\w*(?:\s*\[[^\]]*\])*\s*(?:<=|=)(?!=)\s*)(?P<rhs>.+?)\s*;\s*$")
ASSIGNED_NAME = re.compile(
    r"^\s*(?:assign\s+|wire\s+(?:\[[^\]]*\]\s*)?)?([A-Za-z_]\w*)(?:\s*\[[^\]]*\])*\s*(?:<=|=)(?!=)")
CONTROL_WORDS = re.compile(r"\b(if|case|casez|casex|for)\b|\?|[A-Za-z_]\w*(valid|ready|full|empty|count)\w*|"
                           r"\b(valid|ready|full|empty|count)\w*")
CONTROL_TARGET = re.compile(r"(_state_reg|_next)$")


def split_comment(text):
    position = text.find("//")
    if position < 0:
        return text, ""
    return text[:position], text[position:]


def depth_map(code):
    """Parenthesis and bracket depth before each character."""
    parens, brackets, depth = 0, 0, []
    for char in code:
        depth.append((parens, brackets))
        if char == "(":
            parens += 1
        elif char == ")":
            parens -= 1
        elif char == "[":
            brackets += 1
        elif char == "]":
            brackets -= 1
    return depth


def assignment_position(code):
    """Index of the statement's own = or <=, or -1."""
    depth = depth_map(code)
    for index, char in enumerate(code):
        if depth[index][0] != 0 or depth[index][1] != 0:
            continue
        if char == "<" and code[index + 1:index + 2] == "=" and code[index - 1:index] != "<":
            return index
        if char == "=" and code[index + 1:index + 2] != "=" and code[index - 1:index] not in "=!<>":
            return index
    return -1


def previous_is_operand(code, index):
    before = code[:index].rstrip()
    return bool(before) and (before[-1].isalnum() or before[-1] in "_)]}'")


# Operators: each returns a list of (start, end, replacement) in the code part

def simple(pattern, replacement, outside_brackets=False, binary=False):
    regex = re.compile(pattern)

    def finder(code):
        depth = depth_map(code)
        assign = assignment_position(code)
        found = []
        for match in regex.finditer(code):
            start = match.start()
            if start == assign:
                continue
            if outside_brackets and depth[start][1] != 0:
                continue
            if binary and not previous_is_operand(code, start):
                continue
            found.append((start, match.end(), replacement))
        return found

    return finder


def invert_condition(code):
    found = []
    for match in re.finditer(r"\bif\s*\(", code):
        open_index = match.end() - 1
        level = 0
        for index in range(open_index, len(code)):
            if code[index] == "(":
                level += 1
            elif code[index] == ")":
                level -= 1
                if level == 0:
                    condition = code[open_index + 1:index]
                    found.append((open_index, index + 1, f"(!({condition}))"))
                    break
    return found


LITERAL = re.compile(r"(?<![\w'])(?:(\d+)'([bdh])([0-9a-fA-F_]+)|(\d+))(?![\w'])")


def constant_off_by_one(code):
    depth = depth_map(code)
    found = []
    for match in LITERAL.finditer(code):
        if depth[match.start()][1] != 0:
            continue
        width, base, digits, decimal = match.groups()
        if decimal is not None:
            found.append((match.start(), match.end(), str(int(decimal) + 1)))
            continue
        radix = {"b": 2, "d": 10, "h": 16}[base]
        value = int(digits.replace("_", ""), radix)
        limit = 1 << int(width)
        value = value + 1 if value + 1 < limit else value - 1
        if base == "b":
            text = format(value, "0%db" % int(width))
        elif base == "h":
            text = format(value, "0%dX" % len(digits.replace("_", "")))
        else:
            text = str(value)
        found.append((match.start(), match.end(), f"{width}'{base}{text}"))
    return found


def swap_bit_index(code):
    found = []
    for match in re.finditer(r"(?<=[\w\]])\[(\d+)\]", code):
        index = int(match.group(1))
        found.append((match.start(), match.end(), f"[{index ^ 1}]"))
    return found


def stuck_at_zero(code):
    match = ASSIGNMENT.match(code)
    if not match or re.fullmatch(r"(\d+'[bdh])?0+", match.group("rhs").replace("_", "")):
        return []
    return [(match.start("rhs"), match.end("rhs"), "0")]


OPERATORS = [
    ("eq_to_ne", simple(r"(?<![=!<>])==(?!=)", "!=")),
    ("ne_to_eq", simple(r"!=(?!=)", "==")),
    ("lt_to_ge", simple(r"(?<![<])<(?![<=])", ">=")),
    ("gt_to_le", simple(r"(?<![>=\-])>(?![>=])", "<=")),
    ("le_to_gt", simple(r"(?<![<])<=", ">")),
    ("ge_to_lt", simple(r"(?<![>])>=", "<")),
    ("add_to_sub", simple(r"(?<![+])\+(?![+:])", "-", outside_brackets=True, binary=True)),
    ("sub_to_add", simple(r"(?<![-])-(?![-:>])", "+", outside_brackets=True, binary=True)),
    ("and_to_or", simple(r"&&", "||")),
    ("or_to_and", simple(r"\|\|", "&&")),
    ("bitand_to_bitor", simple(r"(?<![&])&(?![&])", "|", binary=True)),
    ("bitor_to_bitand", simple(r"(?<![|])\|(?![|])", "&", binary=True)),
    ("xor_to_xnor", simple(r"(?<![~])\^(?![~])", "~^", binary=True)),
    ("invert_condition", invert_condition),
    ("constant_off_by_one", constant_off_by_one),
    ("swap_bit_index", swap_bit_index),
    ("stuck_at_zero", stuck_at_zero),
]


def mutations(code):
    """Applicable operators of a code line, in the fixed order above."""
    result = []
    for name, finder in OPERATORS:
        sites = [site for site in finder(code) if code[site[0]:site[1]] != site[2]]
        if sites:
            result.append((name, sites))
    return result


def scan(path):
    """Drawable lines of one file: list of (line number, is control)."""
    lines = open(os.path.join(ROOT, path), encoding="utf-8").read().split("\n")
    drawable = []
    conditionals = []
    always_depth = None
    pending_always = False
    for number, text in enumerate(lines, 1):
        code, _ = split_comment(text)
        stripped = code.strip()

        # Lines only synthesis sees are never simulated
        directive = re.match(r"`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", stripped)
        if directive:
            kind, macro = directive.groups()
            if kind in ("ifdef", "ifndef"):
                conditionals.append((macro, kind == "ifdef"))
            elif kind in ("else", "elsif") and conditionals:
                macro_name, synthesis_only = conditionals[-1]
                conditionals[-1] = (macro_name, not synthesis_only)
            elif kind == "endif" and conditionals:
                conditionals.pop()
            continue
        hidden = any(macro == "SYNTHESIS" and synthesis_only for macro, synthesis_only in conditionals)

        # Always block extent from begin/end nesting
        if re.match(r"always\b", stripped):
            always_depth = 0
            pending_always = True
        in_always = always_depth is not None
        if in_always:
            opened = len(re.findall(r"\bbegin\b", code))
            closed = len(re.findall(r"\bend\b", code))
            always_depth += opened - closed
            if opened:
                pending_always = False
            elif pending_always and stripped.endswith(";") and not stripped.startswith("always"):
                pending_always = False
                always_depth = None
            if always_depth is not None and always_depth <= 0 and not pending_always:
                always_depth = None

        if hidden or not stripped or stripped.startswith("always"):
            continue
        if SKIPPED_START.match(stripped) and not WIRE_ASSIGNMENT.match(stripped):
            continue
        if stripped.startswith("wire") and not WIRE_ASSIGNMENT.match(stripped):
            continue
        if "\t" in text or not mutations(code):
            continue

        target = ASSIGNED_NAME.match(code)
        control = bool(CONTROL_WORDS.search(code)) or (
            in_always and target is not None and bool(CONTROL_TARGET.search(target.group(1))))
        drawable.append((number, control))
    return drawable


# Table

def read_table(path):
    rows = []
    if not os.path.exists(path):
        return rows
    for text in open(path, encoding="utf-8").read().splitlines():
        if not text.strip() or text.startswith("id\t") or text.startswith("#"):
            continue
        fields = text.split("\t")
        if len(fields) != len(COLUMNS):
            raise SystemExit(f"{path}: malformed row: {text}")
        row = dict(zip(COLUMNS, fields))
        row["old"] = unescape(row["old"])
        row["new"] = unescape(row["new"])
        rows.append(row)
    return rows


def escape(text):
    return text.replace("\\", "\\\\").replace("\t", "\\t")


def unescape(text):
    return re.sub(r"\\(.)", lambda match: "\t" if match.group(1) == "t" else match.group(1), text)


def random_source(path, seed, tag):
    with open(path, "wb") as out:
        for block in range(16384):
            out.write(hashlib.sha256(f"{seed}:{tag}:{block}".encode()).digest())


def shuf_pick(pool, count, seed, tag, workdir):
    if count <= 0 or not pool:
        return []
    source = os.path.join(workdir, f"random_{tag}")
    random_source(source, seed, tag)
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(pool) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.split()


def line_filter(text):
    """Set of line numbers in a --lines list, or None for every line."""
    if not text:
        return None
    numbers = set()
    for item in re.split(r"[\s,]+", text.strip()):
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", item)
        if not match:
            raise SystemExit(f"draw: bad --lines item {item}")
        first = int(match.group(1))
        last = int(match.group(2) or first)
        numbers.update(range(first, last + 1))
    return numbers


def draw(args):
    table = os.path.join(ROOT, args.table)
    allowed = line_filter(args.lines)
    rows = read_table(table)
    taken = {(row["file"], int(row["line"])) for row in rows}
    files = sorted({os.path.relpath(path, ROOT)
                    for pattern in args.files.split()
                    for path in glob.glob(os.path.join(ROOT, pattern))})
    if not files:
        raise SystemExit(f"draw: no file matches {args.files}")

    control_pool, data_pool = [], []
    for path in files:
        for number, control in scan(path):
            if allowed is not None and number not in allowed:
                continue
            if (path, number) not in taken:
                (control_pool if control else data_pool).append(f"{path}:{number}")

    control_count = args.count - args.count // 2
    data_count = args.count // 2
    if len(control_pool) < control_count:
        print(f"draw: only {len(control_pool)} control lines, the rest from data lines")
        data_count += control_count - len(control_pool)
        control_count = len(control_pool)
    if len(data_pool) < data_count:
        print(f"draw: only {len(data_pool)} data lines, the rest from control lines")
        control_count = min(len(control_pool), control_count + data_count - len(data_pool))
        data_count = len(data_pool)
    if control_count + data_count < args.count:
        raise SystemExit(f"draw: only {control_count + data_count} drawable lines for {args.count}")

    os.makedirs(os.path.join(ROOT, WORK), exist_ok=True)
    with tempfile.TemporaryDirectory(dir=os.path.join(ROOT, WORK)) as workdir:
        picked = (shuf_pick(control_pool, control_count, args.seed, "control", workdir)
                  + shuf_pick(data_pool, data_count, args.seed, "data", workdir))

    numbers = [int(row["id"][1:]) for row in rows if re.fullmatch(r"M\d+", row["id"])]
    next_number = max(numbers, default=0) + 1
    new_rows = []
    for site in picked:
        path, number = site.rsplit(":", 1)
        number = int(number)
        text = open(os.path.join(ROOT, path), encoding="utf-8").read().split("\n")[number - 1]
        code, comment = split_comment(text)
        generator = random.Random(f"{args.seed}:{path}:{number}")
        operator, sites = generator.choice(mutations(code))
        start, end, replacement = generator.choice(sites)
        mutated = code[:start] + replacement + code[end:] + comment
        new_rows.append({"id": f"M{next_number:03d}", "unit": args.unit, "file": path,
                         "line": str(number), "old": text.strip(), "new": mutated.strip(),
                         "test": args.test, "operator": operator})
        next_number += 1

    os.makedirs(os.path.dirname(table), exist_ok=True)
    write_header = not os.path.exists(table) or os.path.getsize(table) == 0
    with open(table, "a", encoding="utf-8") as out:
        if write_header:
            out.write("\t".join(COLUMNS) + "\n")
        command = f"# draw --unit {args.unit} --files '{args.files}'"
        if args.lines:
            command += f" --lines '{args.lines}'"
        command += f" --count {args.count} --test {args.test} --seed {args.seed}"
        out.write(command + "\n")
        for row in new_rows:
            out.write("\t".join(escape(row[column]) for column in COLUMNS) + "\n")
    for row in new_rows:
        print(f"{row['id']} {row['file']}:{row['line']} {row['operator']}\n"
              f"    - {row['old']}\n    + {row['new']}")
    print(f"draw: {len(new_rows)} rows added to {args.table}")
    return 0


# Run

def copy_tree(destination):
    if os.path.exists(destination):
        shutil.rmtree(destination)
    os.makedirs(destination)
    for item in TREE:
        source = os.path.join(ROOT, item)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(destination, item))
        elif os.path.exists(source):
            shutil.copy2(source, destination)


def run_tests(tree, tests, jobs, groups, timeout):
    """Run tests in a copied tree; returns {test: raw outcome or None}."""
    # Variables given to an outer make (COVERAGE, BUILD) must not reach the
    # copies. Make exports its command-line variables to the environment as
    # well as in MAKEFLAGS, so they are dropped from both. An inherited BUILD
    # would make a copy build its mutated bench in the outer run's folder.
    words = os.environ.get("MAKEFLAGS", "").split()
    outer = words[words.index("--") + 1:] if "--" in words else []
    given = {word.split("=", 1)[0] for word in outer if "=" in word}
    environment = {name: value for name, value in os.environ.items()
                   if name not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")
                   and name not in given}
    environment.setdefault("CCACHE_DIR", os.path.join(ROOT, "build", "ccache"))
    # Flags and C++ split as in the coverage run, so that the compiler cache
    # serves every file a mutation leaves unchanged
    command = ["make", "--no-print-directory", "test", f"T={' '.join(tests)}", "COVERAGE=1",
               "MUTANT=1", "BUILD=build", f"JOBS={jobs}", f"OUTPUT_GROUPS={groups}"]
    with open(os.path.join(tree, "run.log"), "w", encoding="utf-8") as log:
        process = subprocess.Popen(command, cwd=tree, stdout=log, stderr=subprocess.STDOUT,
                                   env=environment, start_new_session=True)
        try:
            process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            # The simulator runs below make, so the whole group goes
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return {test: "TIMEOUT" for test in tests}
    outcomes = {}
    for test in tests:
        outcomes[test] = read_result(os.path.join(tree, "build", "cov", "test", f"{test}.result"))
    return outcomes


def read_result(path, since=None):
    """Raw outcome in a test's result file, or None."""
    try:
        if since is not None and os.path.getmtime(path) < since:
            return None
        fields = open(path, encoding="utf-8").read().split()
    except OSError:
        return None
    return fields[0] if fields else None


def beside_baseline(directory, tests, baseline, since, limit):
    """Take the results of the run beside as they come; True when it is over."""
    for test in tests:
        if test not in baseline:
            outcome = read_result(os.path.join(directory, f"{test}.result"), since)
            if outcome is not None:
                baseline[test] = outcome
                if outcome != "PASS":
                    print(f"mutants: {test} does not pass on the unchanged tree ({outcome})")
    # The run is over when its summary is written, or when make ci marks its
    # end, which it also does for a run that stopped before its summary
    over = False
    for name in ("summary.txt", "run.over"):
        path = os.path.join(directory, name)
        if os.path.exists(path) and os.path.getmtime(path) >= since:
            over = True
    if time.time() - since > limit:
        print(f"mutants: no summary in {directory} after {limit} s")
        over = True
    if over:
        for test in tests:
            if test not in baseline:
                print(f"mutants: {test} has no result in {directory}")
                baseline[test] = None
    return over


def run_one(row, baseline, groups, timeout):
    if baseline.get(row["test"]) != "PASS":
        return "NO-BASELINE"
    tree = os.path.join(ROOT, WORK, row["id"])
    copy_tree(tree)
    path = os.path.join(tree, row["file"])
    if not os.path.exists(path):
        return "LINE-GONE"
    lines = open(path, encoding="utf-8").read().split("\n")
    number = int(row["line"])
    if number > len(lines) or row["old"] not in lines[number - 1]:
        return "LINE-GONE"
    lines[number - 1] = lines[number - 1].replace(row["old"], row["new"], 1)
    with open(path, "w", encoding="utf-8") as out:
        out.write("\n".join(lines))
    outcome = run_tests(tree, [row["test"]], 1, groups, timeout)[row["test"]]
    # The copy's built bench takes a few hundred megabytes and the compiler
    # cache already holds its objects, so only the logs are kept
    shutil.rmtree(os.path.join(tree, "build", "cov", "bench"), ignore_errors=True)
    return {"FAIL": "KILLED", "PASS": "SURVIVED", "TIMEOUT": "TIMEOUT", "NORUN": "BUILD-ERROR",
            None: "BUILD-ERROR"}[outcome]


def run(args):
    started = time.time()
    rows = read_table(os.path.join(ROOT, args.table))
    if not rows:
        print("no mutants drawn yet")
        return 0
    if args.id:
        unknown = set(args.id) - {row["id"] for row in rows}
        if unknown:
            raise SystemExit(f"run: no row {' '.join(sorted(unknown))} in {args.table}")
        rows = [row for row in rows if row["id"] in args.id]

    waivers = {}
    waiver_path = os.path.join(ROOT, args.waivers)
    if os.path.exists(waiver_path):
        for text in open(waiver_path, encoding="utf-8").read().splitlines():
            if text.strip() and not text.startswith("id\t"):
                identifier, _, reason = text.partition("\t")
                if not reason.strip():
                    raise SystemExit(f"{args.waivers}: waiver {identifier} has no reason")
                waivers[identifier] = reason.strip()

    listed = subprocess.run(["make", "-s", "--no-print-directory", "list-tests"], cwd=ROOT,
                            capture_output=True, text=True, check=True).stdout.split()
    tests = sorted({row["test"] for row in rows if row["test"] in listed})
    baseline = {}
    if args.beside:
        print(f"mutants: baseline of {len(tests)} tests from the run beside in {args.beside}")
        over = not tests
    else:
        print(f"mutants: baseline of {len(tests)} tests")
        baseline_tree = os.path.join(ROOT, WORK, "baseline")
        copy_tree(baseline_tree)
        if tests:
            baseline = run_tests(baseline_tree, tests, args.jobs, args.output_groups, args.timeout)
        for test in tests:
            if baseline[test] != "PASS":
                print(f"mutants: {test} does not pass on the unchanged tree ({baseline[test]})")
        over = True

    # Once the baseline has filled the compiler cache, a copy mostly runs
    # Verilator, the linker and its test, one process at a time
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        waiting = list(rows)
        while True:
            for row in list(waiting):
                if row["test"] in baseline or row["test"] not in tests:
                    futures[row["id"]] = pool.submit(run_one, row, baseline, args.output_groups,
                                                     args.timeout)
                    waiting.remove(row)
            if not waiting or over:
                break
            time.sleep(5)
            over = beside_baseline(args.beside, tests, baseline, started, args.beside_limit)
        status = {identifier: future.result() for identifier, future in futures.items()}

    failures = 0
    counts = {}
    report = ["\t".join(["id", "status", "waiver", "unit", "file", "line", "test"])]
    for row in rows:
        result = status[row["id"]]
        counts[result] = counts.get(result, 0) + 1
        waiver = waivers.get(row["id"], "") if result != "KILLED" else ""
        if result != "KILLED" and not waiver:
            failures += 1
        note = f" (waived: {waiver})" if waiver else ""
        print(f"{row['id']} {result}{note} {row['file']}:{row['line']} {row['test']}")
        report.append("\t".join([row["id"], result, waiver, row["unit"], row["file"],
                                 row["line"], row["test"]]))
    os.makedirs(os.path.join(ROOT, WORK), exist_ok=True)
    with open(os.path.join(ROOT, WORK, "report.tsv"), "w", encoding="utf-8") as out:
        out.write("\n".join(report) + "\n")

    print("mutants: " + ", ".join(f"{counts[key]} {key}" for key in sorted(counts))
          + f" of {len(rows)}")
    if len(waivers) > MAX_WAIVERS:
        print(f"mutants: FAILED, {len(waivers)} waivers, at most {MAX_WAIVERS} allowed")
        return 1
    if failures:
        print(f"mutants: FAILED, {failures} not killed and not waived")
        return 1
    return 0


# Relocate


def relocate(args):
    path = os.path.join(ROOT, args.table)
    lines = open(path, encoding="utf-8").read().split("\n")
    gone = 0
    moved = 0
    for index, text in enumerate(lines):
        if not text.strip() or text.startswith("id\t") or text.startswith("#"):
            continue
        fields = text.split("\t")
        row = dict(zip(COLUMNS, fields))
        old = unescape(row["old"])
        source = os.path.join(ROOT, row["file"])
        code = open(source, encoding="utf-8").read().split("\n") if os.path.exists(source) else []
        number = int(row["line"])
        if number <= len(code) and old in code[number - 1]:
            continue
        found = [n + 1 for n, line in enumerate(code) if old in line]
        if not found:
            print(f"{row['id']} gone: {row['file']} no longer holds: {old}")
            gone += 1
            continue
        nearest = min(found, key=lambda n: abs(n - number))
        note = f" ({len(found)} matches, nearest taken)" if len(found) > 1 else ""
        print(f"{row['id']} {row['file']}: line {number} -> {nearest}{note}")
        fields[COLUMNS.index("line")] = str(nearest)
        lines[index] = "\t".join(fields)
        moved += 1
    with open(path, "w", encoding="utf-8") as out:
        out.write("\n".join(lines))
    print(f"relocate: {moved} rows moved, {gone} gone")
    return 1 if gone else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    commands = parser.add_subparsers(dest="command", required=True)

    draw_parser = commands.add_parser("draw", help="append rows to the table")
    draw_parser.add_argument("--unit", required=True)
    draw_parser.add_argument("--files", required=True, help="glob patterns, space separated")
    draw_parser.add_argument("--lines", help="line numbers and ranges, such as \"120-140 395\"")
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--test", required=True)
    draw_parser.add_argument("--seed", type=int, required=True)
    draw_parser.add_argument("--table", default=TABLE)

    run_parser = commands.add_parser("run", help="apply and test every row")
    run_parser.add_argument("--id", action="append")
    run_parser.add_argument("--table", default=TABLE)
    run_parser.add_argument("--waivers", default=WAIVERS)
    run_parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)),
                            help="processes at a time, the cores given by default")
    run_parser.add_argument("--timeout", type=int, default=3600, help="wall clock seconds a copy")
    run_parser.add_argument("--output-groups", type=int, default=len(os.sched_getaffinity(0)),
                            help="C++ split, as in the coverage run")
    run_parser.add_argument("--beside", metavar="DIR", help="results of a coverage run beside")
    run_parser.add_argument("--beside-limit", type=int, default=14400,
                            help="wall clock seconds to wait for the run beside")

    relocate_parser = commands.add_parser("relocate", help="follow moved lines")
    relocate_parser.add_argument("--table", default=TABLE)

    args = parser.parse_args()
    if args.command == "draw":
        return draw(args)
    if args.command == "relocate":
        return relocate(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
