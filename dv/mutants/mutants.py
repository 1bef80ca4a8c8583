#!/usr/bin/env python3
"""Planted-fault (mutant) draw and run for the RTL.

draw: picks lines with shuf from a fixed random source, half of them control
logic, and gives each the first operator of OPERATORS that applies. New rows
are appended to the table; rows already in it are kept. A new row takes the
number after the largest in the table, the retired list or the table's
committed history.
retire: moves a row whose line is gone or that does not build out of the
table and into the retired list, so that its number is never drawn again.
run: applies each selected mutant to a copy of the repository and runs the
test named in its row. A mutant is killed only when that test fails in
simulation; a build error is reported as such and is never a kill.
"""

import argparse
import concurrent.futures
import hashlib
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
RETIRED = os.path.join(ROOT, "dv", "mutants", "retired.tsv")
# wall-clock limit of one test run; a time-out is never a kill
RUN_TIMEOUT = 1800
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "status"]
RETIRED_FIELDS = ["id", "reason"]
RETIRE_REASONS = ("line gone", "no build")

# A row starts only while this much memory stays free for other work on the
# machine, counting every running row at the peak of the largest unit test
# (under 1 GB).
MEMORY_FLOOR = 3 << 30
RUN_MEMORY = 1 << 30

# Rows of the longest tests start first, so that none runs alone at the end.
# A waived or equivalent row runs its whole test, and goes first among them.
TEST_ORDER = ["test-pattern", "test-order", "test-book", "test-window", "test-heavy",
              "test-sketch", "test-pdir", "test-csr", "test-alert", "test-throttle"]

# rtl directory -> unit test that must catch its mutants; files whose path
# starts with a key of PREFIX_TESTS have a test of their own
UNIT_TESTS = {
    "ingest": "test-ingest",
    "front": "test-front",
    "seq": "test-seq",
    "order": "test-order",
    "book": "test-book",
    "window": "test-window",
    "sketch": "test-sketch",
    "alert": "test-alert",
    "csr": "test-csr",
    "pattern": "test-pattern",
    "throttle": "test-throttle",
}
PREFIX_TESTS = {
    "rtl/window/vq_pdir.sv": "test-pdir",
    "rtl/sketch/vq_heavy": "test-heavy",
    # the shared adders against plain sums
    "rtl/lib/vq_prefix_adder.sv": "test-lib",
    "rtl/lib/vq_carry_save.sv": "test-lib",
}
# library files that a draw may take, each with the test of PREFIX_TESTS
LIB_FILES = [path for path in PREFIX_TESTS if path.startswith("rtl/lib/")]


def test_for(path):
    for prefix, test in PREFIX_TESTS.items():
        if path.startswith(prefix):
            return test
    return UNIT_TESTS[path.split("/")[1]]

# fixed operator list, tried in this order on each drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"<=(?=[^=])", "<"),
    (r">=", ">"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![-=<>])>(?![>=])", ">="),
    (r"\+ 1\b(?!')", "+ 2"),
    (r"- 1\b(?!')", "- 2"),
    (r"\+", "-"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"\|(?!\|)", "&"),
    (r"&(?!&)", "|"),
    (r"!(?!=)", ""),
]

CONTROL = re.compile(r"\b(if|case|valid|ready|enable|state|busy|full|empty|done|stall|_en\b|_q\s*<=\s*1'b)")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|logic|localparam|parameter|typedef|end|begin|else\s*begin|\)|\(|always|assign\s+\w+\s*=\s*\w+;|genvar|for\b|default)")


def changed_lines(base):
    # lines added or changed since base, as path -> set of line numbers
    diff = subprocess.run(["git", "diff", "-U0", base, "--", "rtl"], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    changed, path = {}, None
    for text in diff.splitlines():
        if text.startswith("+++ "):
            path = text[6:] if text.startswith("+++ b/") else None
        elif text.startswith("@@") and path:
            start, _, count = re.search(r"\+(\d+)(,(\d+))?", text).groups()
            count = 1 if count is None else int(count)
            changed.setdefault(path, set()).update(range(int(start), int(start) + count))
    return changed


def unit_files(unit):
    if unit == "lib":
        return LIB_FILES
    folder = os.path.join(ROOT, "rtl", unit)
    if not os.path.isdir(folder):
        return []
    # checkers that run only in simulation are not design lines
    return [os.path.join("rtl", unit, name) for name in sorted(os.listdir(folder))
            if name.endswith(".sv") and not name.endswith("_check.sv")]


def candidate_lines(units, changed=None):
    control, data = [], []
    for unit in sorted(units):
        for path in unit_files(unit):
            with open(os.path.join(ROOT, path)) as handle:
                checker = False
                depth = 0
                for number, text in enumerate(handle, start=1):
                    # code for simulation alone is a checker, not design,
                    # and so is every line of an assertion or cover macro
                    if re.match(r"\s*`ifndef\s+SYNTHESIS", text):
                        checker = True
                    elif checker and re.match(r"\s*`(endif|else)", text):
                        checker = False
                    opened = depth > 0 or re.search(r"`VQ_(ASSERT|COVER)", text)
                    if opened:
                        code = text.split("//")[0]
                        depth = max(depth + code.count("(") - code.count(")"), 0)
                    if checker or opened or SKIP.match(text) or "VQ_ASSERT" in text or "VQ_COVER" in text or "rst_n" in text:
                        continue
                    if changed is not None and number not in changed.get(path, ()):
                        continue
                    if mutate(text) is None:
                        continue
                    entry = f"{path}:{number}"
                    (control if CONTROL.search(text) else data).append(entry)
    return control, data


ASSIGNMENT = re.compile(r"^(\s*(?:assign\s+)?[\w\.\[\]:+\-' ]+?\s*(?:<=|=)(?!=))")


def mutate(text):
    # only the right-hand side of an assignment is mutated, so that an
    # assignment never turns into a comparison
    code = text.split("//")[0]
    head = ""
    match = ASSIGNMENT.match(code)
    if match:
        head = match.group(1)
    body = code[len(head):]
    for pattern, replacement in OPERATORS:
        found = re.search(pattern, body)
        if found:
            new = head + body[:found.start()] + replacement + body[found.end():]
            return new.rstrip("\n") + text[len(code):].rstrip("\n")
    return None


def shuf(lines, count, seed):
    # shuf reads its randomness from a file; a hash chain of the seed keeps the draw repeatable
    source = os.path.join(ROOT, "build", "mutants", f"random_{seed}")
    os.makedirs(os.path.dirname(source), exist_ok=True)
    block = str(seed).encode()
    with open(source, "wb") as handle:
        for _ in range(4096):
            block = hashlib.sha256(block).digest()
            handle.write(block)
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def read_tsv(path, fields):
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        reader = csv.DictReader(handle, delimiter="\t")
        if reader.fieldnames != fields:
            sys.exit(f"{os.path.relpath(path, ROOT)}: columns {reader.fieldnames}, expected {fields}")
        return list(reader)


def write_tsv(path, fields, rows):
    with open(path, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=fields, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def read_table():
    rows = read_tsv(TABLE, FIELDS)
    check_numbers(rows, read_tsv(RETIRED, RETIRED_FIELDS))
    return rows


def write_table(rows):
    write_tsv(TABLE, FIELDS, rows)


def check_numbers(rows, retired):
    # Every number up to the largest is either a row or retired, exactly once,
    # so a row that left without its number being retired is caught here.
    problems = []
    seen = {}
    for source, entries in (("table", rows), ("retired list", retired)):
        for entry in entries:
            number = entry["id"]
            if not number.isdigit() or number.startswith("0"):
                problems.append(f"{source}: id {number!r} is not a plain number")
            elif number in seen:
                problems.append(f"{source}: id {number} is already in the {seen[number]}")
            else:
                seen[number] = source
    for entry in retired:
        if not entry["reason"].startswith(RETIRE_REASONS):
            problems.append(f"retired list: id {entry['id']} has no reason of {RETIRE_REASONS}")
    numbers = [int(number) for number in seen if number.isdigit()]
    missing = sorted(set(range(1, max(numbers, default=0) + 1)) - set(numbers))
    if missing:
        problems.append(f"ids neither in the table nor retired: {' '.join(map(str, missing))}")
    if problems:
        sys.exit("mutant table refused:\n  " + "\n  ".join(problems))


def next_number(rows):
    # The committed history of the table also counts, because a last row taken
    # out by hand leaves no gap that check_numbers could find.
    retired = read_tsv(RETIRED, RETIRED_FIELDS)
    history = subprocess.run(["git", "log", "-p", "--format=", "--", os.path.relpath(TABLE, ROOT)],
                             cwd=ROOT, capture_output=True, text=True)
    if history.returncode != 0:
        sys.exit(f"a draw needs the history of the table: {history.stderr.strip()}")
    used = [int(number) for number in re.findall(r"^[-+ ](\d+)\t", history.stdout, re.M)]
    return max([int(entry["id"]) for entry in rows + retired] + used + [0]) + 1


def draw(args):
    rows = read_table()
    # a line already in the table is known by its text, since it may have moved
    taken = {(row["file"], row["old"]) for row in rows}
    units = args.units.split(",") if args.units else list(UNIT_TESTS)
    unknown = [unit for unit in units if unit not in UNIT_TESTS and unit != "lib"]
    if unknown:
        print(f"no unit test for {', '.join(unknown)}")
        return 1
    changed = changed_lines(args.changed) if args.changed else None
    control, data = candidate_lines(units, changed)
    control = [entry for entry in control if (entry.split(":")[0], line_text(entry)) not in taken]
    data = [entry for entry in data if (entry.split(":")[0], line_text(entry)) not in taken]
    # half of a draw is control logic, unless it evens out earlier draws
    half = {"half": args.count // 2, "control": args.count, "data": 0}[args.kind]
    picks = [(entry, "control") for entry in shuf(control, half, args.seed)] if half else []
    if args.count > half:
        picks += [(entry, "data") for entry in shuf(data, args.count - half, args.seed)]
    next_id = next_number(rows)
    for entry, kind in picks:
        path, number = entry.split(":")
        old = line_text(entry)
        unit = path.split("/")[1]
        rows.append({"id": str(next_id), "unit": unit, "file": path, "line": number, "kind": kind,
                     "old": old, "new": mutate(old).strip(), "test": test_for(path),
                     "status": "drawn"})
        next_id += 1
    write_table(rows)
    print(f"{len(picks)} mutants drawn, {len(rows)} in the table")
    return 0


def retire(args):
    rows = read_table()
    if not args.reason.startswith(RETIRE_REASONS):
        print(f"a row leaves only with a reason starting with {' or '.join(RETIRE_REASONS)}")
        return 1
    if not any(row["id"] == args.id for row in rows):
        print(f"no row {args.id} in the table")
        return 1
    retired = read_tsv(RETIRED, RETIRED_FIELDS)
    retired.append({"id": args.id, "reason": args.reason})
    write_tsv(RETIRED, RETIRED_FIELDS, sorted(retired, key=lambda entry: int(entry["id"])))
    write_table([row for row in rows if row["id"] != args.id])
    print(f"row {args.id} retired")
    return 0


def line_text(entry):
    path, number = entry.split(":")
    with open(os.path.join(ROOT, path)) as handle:
        return handle.readlines()[int(number) - 1].strip()


def locate(lines, row):
    # an edit above a drawn line moves it; the row follows its text to the
    # nearest line that still holds it, and is gone only when none does
    recorded = int(row["line"]) - 1
    found = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not found:
        return None
    return min(found, key=lambda index: abs(index - recorded))


def apply_row(path, row):
    # the file's lines with the row's fault in place, and the line it took,
    # or None when the line is gone
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        lines = handle.readlines()
    index = locate(lines, row)
    if index is None:
        return None
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    return lines, index


# process groups of the commands still running, ended when the run is stopped
LIVE_GROUPS = set()
GROUPS_LOCK = threading.Lock()
STOPPING = threading.Event()


def call(command, cwd, log, timeout=None):
    # returns the exit code, or None after a time-out, and the CPU seconds of
    # the command and everything it waited for
    with GROUPS_LOCK, open(log, "a") as handle:
        if STOPPING.is_set():
            raise RuntimeError("mutant run stopped")
        process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        LIVE_GROUPS.add(process.pid)
    expired = threading.Event()

    def stop():
        expired.set()
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    timer = threading.Timer(timeout, stop) if timeout else None
    if timer:
        timer.start()
    _, status, usage = os.wait4(process.pid, 0)
    with GROUPS_LOCK:
        LIVE_GROUPS.discard(process.pid)
    if timer:
        timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    seconds = usage.ru_utime + usage.ru_stime
    return (None if expired.is_set() else process.returncode), seconds


def run_one(row, workdir):
    # the outcome, the number of simulations that ran and the CPU seconds
    copy = os.path.join(workdir, f"m{row['id']}")
    if os.path.exists(copy):
        shutil.rmtree(copy)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", "build-*", ".git"))
    target = os.path.join(copy, row["file"])
    applied = apply_row(target, row)
    if applied is None:
        return "line gone", 0, 0.0
    lines, _ = applied
    with open(target, "w") as handle:
        handle.writelines(lines)
    log = os.path.join(copy, "mutant.log")

    # A mutant builds when lint and the elaboration check accept the reduced
    # build. Both builds compile the same unit sources, so the full build is
    # not linted again. The elaboration check refuses a loop that never ends,
    # as synthesis would.
    code, seconds = call(["make", "-s", "lint-slang", "elab", "BUILDS=reduced"], copy, log)
    if code != 0:
        return "no build", 0, seconds

    # The record holds one word a simulation: passed, failed (the test's own
    # checks), refused (a build error) or other. Each simulation stops at its
    # first error, and the make target at its first failed simulation.
    record = os.path.join(copy, "build", "mutant", "record")
    os.makedirs(os.path.dirname(record))
    code, test_seconds = call(["make", "-s", row["test"], f"SIM_RECORD={record}"], copy, log,
                              timeout=RUN_TIMEOUT)
    seconds += test_seconds
    words = open(record).read().split() if os.path.exists(record) else []
    shutil.rmtree(record + ".cache", ignore_errors=True)
    if code is None:
        return "timed out", len(words), seconds
    if "refused" in words:
        return "no build", len(words), seconds
    if code == 0 and words and all(word == "passed" for word in words):
        return "survived", len(words), seconds
    if code != 0 and words and words[-1] == "failed":
        return "killed", len(words), seconds
    return "no verdict", len(words), seconds


def memory_available():
    with open("/proc/meminfo") as handle:
        for text in handle:
            if text.startswith("MemAvailable:"):
                return int(text.split()[1]) * 1024
    raise RuntimeError("no MemAvailable in /proc/meminfo")


def run_order(row):
    test = row["test"]
    rank = TEST_ORDER.index(test) if test in TEST_ORDER else len(TEST_ORDER)
    whole = row["status"].startswith(("waived", "equivalent"))
    return rank, not whole


def run(args):
    rows = read_table()
    units = set(args.units.split(",")) if args.units else None
    ids = set(args.ids.split(",")) if args.ids else None
    workdir = os.path.join(ROOT, "build", "mutants")
    os.makedirs(workdir, exist_ok=True)
    selected = [row for row in rows if (units is None or row["unit"] in units)
                and (ids is None or row["id"] in ids)]
    if not selected:
        print("no mutants selected")
        return 1
    waived = {row["id"] for row in rows if row["status"].startswith(("waived", "equivalent"))}

    # longest first, each start held back while memory is short
    start = time.monotonic()
    pending = sorted(selected, key=run_order)
    running = {}
    results = {}
    signal.signal(signal.SIGTERM, lambda number, frame: sys.exit("mutant run stopped"))
    pool = concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs)
    try:
        while pending or running:
            while pending and len(running) < args.jobs and (
                    not running or memory_available() >= MEMORY_FLOOR + RUN_MEMORY * (len(running) + 1)):
                row = pending.pop(0)
                running[pool.submit(run_one, row, workdir)] = row
            done, _ = concurrent.futures.wait(running, timeout=2,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                results[running.pop(future)["id"]] = future.result()
    finally:
        # the simulations run in sessions of their own, which an interrupt does not reach
        with GROUPS_LOCK:
            STOPPING.set()
            for group in LIVE_GROUPS:
                try:
                    os.killpg(group, signal.SIGKILL)
                except ProcessLookupError:
                    pass
        pool.shutdown(wait=True, cancel_futures=True)
    wall = time.monotonic() - start

    failures = 0
    with open(os.path.join(workdir, "times.tsv"), "w") as times:
        times.write("id\ttest\tresult\truns\tcpu_seconds\n")
        for row in selected:
            result, runs, seconds = results[row["id"]]
            verdict = "ok" if result == "killed" or row["id"] in waived else "FAIL"
            if verdict == "FAIL":
                failures += 1
            print(f"mutant {row['id']} {row['file']}:{row['line']} {result} by {row['test']} {verdict}")
            times.write(f"{row['id']}\t{row['test']}\t{result}\t{runs}\t{seconds:.1f}\n")
    cpu = sum(seconds for _, _, seconds in results.values())
    print(f"{len(selected) - failures} passed, {failures} failed")
    print(f"{cpu:.0f} s of CPU time in {wall:.0f} s, {args.jobs} at a time")
    return 1 if failures else 0


def prove(args):
    # equivalence of a surviving mutant's module with the original: by eqy,
    # or, where equivalence/<module>_miter.sv holds a miter of the module
    # against its copy <module>_gate, by a proof of that miter
    row = next(row for row in read_table() if row["id"] == args.id)
    work = os.path.join(ROOT, "build", "mutants", f"prove{row['id']}")
    os.makedirs(work, exist_ok=True)
    source = os.path.join(ROOT, row["file"])
    applied = apply_row(source, row)
    if applied is None:
        print(f"mutant {row['id']}: line gone")
        return 1
    gate, index = applied
    module = re.search(r"^module\s+(\w+)", "".join(gate), re.M).group(1)
    folder = os.path.dirname(row["file"])
    packages = ["rtl/pkg/full/vq_cfg_pkg.sv", "rtl/pkg/vq_pkg.sv"]
    packages += sorted(os.path.join(folder, name) for name in os.listdir(os.path.join(ROOT, folder))
                       if name.endswith("_pkg.sv"))
    packages += ["rtl/lib/vq_ram_1r1w.sv", "rtl/lib/vq_ram_dc.sv", "rtl/lib/vq_prefix_adder.sv",
                 "rtl/lib/vq_carry_save.sv"]
    files = " ".join(os.path.join(ROOT, name) for name in packages)
    miter = os.path.join(ROOT, "dv", "mutants", "equivalence", f"{module}_miter.sv")
    if os.path.exists(miter):
        gate_text = re.sub(rf"^module\s+{module}\b", f"module {module}_gate", "".join(gate), flags=re.M)
        with open(os.path.join(work, "gate.sv"), "w") as handle:
            handle.write(gate_text)
        with open(os.path.join(work, "prove.sby"), "w") as handle:
            handle.write("[options]\nmode prove\n\n[engines]\nabc pdr\n\n[script]\n"
                         f"read_slang -I{ROOT}/rtl/lib -DSYNTHESIS {files} {source} {work}/gate.sv {miter} "
                         f"--top {module}_miter\nprep -top {module}_miter\nasync2sync\nmemory_map\nopt_clean\n")
        result = subprocess.run(["sby", "-f", "prove.sby"], cwd=work, capture_output=True, text=True)
    else:
        shutil.copy(source, os.path.join(work, "gold.sv"))
        with open(os.path.join(work, "gate.sv"), "w") as handle:
            handle.writelines(gate)
        with open(os.path.join(work, "prove.eqy"), "w") as handle:
            for side in ("gold", "gate"):
                handle.write(f"[{side}]\nread_slang -I{ROOT}/rtl/lib -DSYNTHESIS {files} {side}.sv --top {module}\n"
                             f"prep -top {module}\n\n")
            handle.write("[strategy sat]\nuse sat\ndepth 5\n")
        result = subprocess.run(["eqy", "-f", "prove.eqy"], cwd=work, capture_output=True, text=True)
    verdict = "equivalent" if result.returncode == 0 else "not proved"
    print(f"mutant {row['id']} {row['file']}:{index + 1} {verdict}")
    return result.returncode


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", type=int, default=1)
    draw_parser.add_argument("--units", default="")
    draw_parser.add_argument("--kind", choices=["half", "control", "data"], default="half")
    # limit the draw to lines added or changed since this commit
    draw_parser.add_argument("--changed", default="")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--units", default="")
    run_parser.add_argument("--ids", default="")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count())
    retire_parser = sub.add_parser("retire")
    retire_parser.add_argument("id")
    retire_parser.add_argument("reason")
    prove_parser = sub.add_parser("prove")
    prove_parser.add_argument("id")
    args = parser.parse_args()
    if args.command == "prove":
        return prove(args)
    if args.command == "draw":
        return draw(args)
    if args.command == "retire":
        return retire(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
