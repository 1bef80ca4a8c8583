#!/usr/bin/env python3
import argparse
import collections
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import threading
import time

# stands in for the simulator in the dry-run commands, so every test runs
# exactly as its make target states it
SIM_MARK = "vq-coverage-sim"

TOP_BENCH = "tb"
COVER_SCOPE = ".u_cover."

VERILATOR_FLAGS = [
    "--main",
    "--exe",
    "--timing",
    "--assert",
    "--coverage-line",
    "--coverage-user",
    "--x-initial",
    "unique",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
]

# the runs take seconds and the heavier models take many minutes to compile
# at the default -Os, so models are compiled at -O1, and at -O0 when one
# generated file is as large as the order table's
LARGE_SOURCE = 16 << 20

RUN_TIMEOUT = 1200


def dry_run(target, build):
    result = subprocess.run(
        ["make", "-n", "--no-print-directory", target, f"SIM={SIM_MARK}", f"BUILD={build}"],
        capture_output=True,
        text=True,
    )
    if result.returncode != 0:
        sys.exit(f"make -n {target} failed:\n{result.stderr}")
    return [line for line in result.stdout.splitlines() if line.strip()]


def parse_sim(line):
    # keep any shell redirection after the simulator call
    match = re.search(r"\s(\d?>|\|\||&&|;)", line)
    shell_tail = line[match.start() :] if match else ""
    tokens = shlex.split(line[: match.start()] if match else line)
    if tokens[:2] != [SIM_MARK, "sim"]:
        sys.exit(f"unexpected simulator command: {line}")

    sim = {"filelist": None, "top": None, "seed": "1", "random": False, "params": [], "plusargs": []}
    args = iter(tokens[2:])
    for arg in args:
        if arg == "-f":
            sim["filelist"] = next(args)
        elif arg == "--top":
            sim["top"] = next(args)
        elif arg == "--seed":
            sim["seed"] = next(args)
        elif arg.startswith("--two-state=random"):
            sim["random"] = True
        elif arg == "--two-state-module":
            next(args)
        elif arg.startswith("-G"):
            sim["params"].append(arg)
        elif arg.startswith("+"):
            sim["plusargs"].append(arg)
        else:
            sys.exit(f"option {arg} has no coverage counterpart: {line}")
    sim["tail"] = shell_tail
    return sim


def build_name(sim):
    name = f"{sim['top']}_{os.path.basename(sim['filelist'])[:-2]}"
    for param in sim["params"]:
        name += "_" + re.sub(r"\W", "", param[2:]).lower()
    return name


def plan(units, top_tests, build):
    jobs = []
    builds = {}
    targets = [(unit, f"test-{unit}") for unit in units]
    targets += [(f"top {test}", f"test-top-{test}") for test in top_tests]
    for unit, target in targets:
        steps = []
        for line in dry_run(target, build):
            if line.startswith(SIM_MARK + " "):
                sim = parse_sim(line)
                sim["build"] = build_name(sim)
                builds[sim["build"]] = sim
                steps.append(sim)
            else:
                steps.append(line)

        # unit runs are independent, top-level steps depend on each other
        if all(isinstance(step, dict) for step in steps):
            for index, step in enumerate(steps):
                jobs.append({"unit": unit, "name": f"{target}-{index + 1}", "steps": [step]})
        else:
            jobs.append({"unit": unit, "name": target, "steps": steps})
    return builds, jobs


def run_logged(command, log, timeout=None):
    with open(log, "w") as out:
        try:
            return subprocess.run(command, shell=True, stdout=out, stderr=subprocess.STDOUT, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            out.write(f"\ntimed out after {timeout} s\n")
            return 124


def compile_one(sim, root, threads, checkers):
    directory = os.path.join(root, "obj", sim["build"])
    command = ["verilator", *VERILATOR_FLAGS, "-j", str(threads), "--top-module", sim["top"]]
    command += sim["params"] + ["-f", sim["filelist"], "-Mdir", directory, "-o", "sim"]

    # the cover checker binds into the design top, so only the top-level
    # testbench compiles it
    if sim["top"] == TOP_BENCH:
        for checker in checkers:
            command += ["-f", checker]
    os.makedirs(directory, exist_ok=True)
    log = directory + ".log"
    code = run_logged(shlex.join(command), log)
    if code != 0:
        return code, log

    largest = max(os.path.getsize(os.path.join(directory, name)) for name in os.listdir(directory) if name.endswith(".cpp"))
    level = "-O0" if largest >= LARGE_SOURCE else "-O1"
    make = ["make", "-C", directory, "-f", f"V{sim['top']}.mk", "-j", str(threads)]
    make += [f"OPT_FAST={level}", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]
    with open(log, "a") as out:
        code = subprocess.run(make, stdout=out, stderr=subprocess.STDOUT).returncode
    return code, log


def run_one(job, root, built, slots):
    run_dir = os.path.join(root, "run")
    log = os.path.join(run_dir, job["name"] + ".log")
    commands = []
    data = []
    for index, step in enumerate(job["steps"]):
        if isinstance(step, str):
            commands.append(step)
            continue
        if built[step["build"]].result() != 0:
            return job, 1, log, data
        dat = os.path.join(run_dir, f"{job['name']}-{index}.dat")
        data.append(dat)
        sim = [os.path.join(root, "obj", step["build"], "sim")] + step["plusargs"]
        sim += [f"+verilator+seed+{step['seed']}", f"+verilator+coverage+file+{dat}"]

        # the random start state covers every module, not only the one that
        # the unit test names
        if step["random"]:
            sim.append("+verilator+rand+reset+2")
        commands.append(shlex.join(sim) + step["tail"])

    for dat in data:
        if os.path.exists(dat):
            os.remove(dat)
    script = "set -e\n" + "\n".join(commands)
    with slots:
        code = run_logged(f"sh -c {shlex.quote(script)}", log, RUN_TIMEOUT)
    missing = [dat for dat in data if not os.path.exists(dat)]
    if code == 0 and missing:
        code = 2
    return job, code, log, data


def announce_build(name, result, failed):
    code, log = result
    if code == 0:
        print(f"built {name}", flush=True)
        return
    failed.append(f"build {name}")
    print(f"BUILD FAILED {name}, see {log}", flush=True)
    subprocess.run(["grep", "-m", "5", "%Error", log])


def line_set(text):
    lines = set()
    for part in text.split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_points(path):
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="latin-1") as data:
        for text in data:
            match = pattern.match(text.rstrip("\n"))
            if not match:
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            points.append((fields, int(match.group(2))))
    return points


def tally(points):
    # a source line or branch counts once however many instances and
    # parameter sets compile it
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    for fields, count in points:
        source = fields.get("f", "")
        if not source.startswith("rtl/"):
            continue
        kind = fields.get("t")
        if kind == "line":
            for number in line_set(fields.get("S", fields.get("l", ""))):
                lines[source][number] = lines[source].get(number, 0) + count
        elif kind == "branch":
            key = (fields.get("l"), fields.get("n"), fields.get("o"))
            branches[source][key] = branches[source].get(key, 0) + count
    return lines, branches


def ratio(hit, total):
    return f"{100.0 * hit / total:5.1f}%" if total else "    -"


def report(merged, units, not_built, root, target):
    lines, branches = tally(read_points(merged))
    by_unit = collections.defaultdict(lambda: [0, 0, 0, 0])
    file_rows = []
    for source in sorted(set(lines) | set(branches)):
        unit = source.split("/")[1]
        row = [
            sum(1 for count in lines[source].values() if count),
            len(lines[source]),
            sum(1 for count in branches[source].values() if count),
            len(branches[source]),
        ]
        file_rows.append((source, row))
        for index, value in enumerate(row):
            by_unit[unit][index] += value

    out = []
    out.append(f"{'unit':<10} {'lines':>13} {'':>6} {'branches':>13} {'':>6}")
    total = [0, 0, 0, 0]
    for unit in sorted(by_unit):
        hit_lines, all_lines, hit_branches, all_branches = by_unit[unit]
        out.append(
            f"{unit:<10} {hit_lines:>6}/{all_lines:<6} {ratio(hit_lines, all_lines)} "
            f"{hit_branches:>6}/{all_branches:<6} {ratio(hit_branches, all_branches)}"
        )
        total = [a + b for a, b in zip(total, by_unit[unit])]
    out.append(
        f"{'total':<10} {total[0]:>6}/{total[1]:<6} {ratio(total[0], total[1])} "
        f"{total[2]:>6}/{total[3]:<6} {ratio(total[2], total[3])}"
    )
    for unit in not_built:
        out.append(f"{unit:<10} not measured, its testbench does not build under Verilator")

    # rtl units with no coverage data at all
    measured = set(by_unit)
    for unit in sorted(os.listdir("rtl")):
        folder = os.path.join("rtl", unit)
        if os.path.isdir(folder) and unit not in measured and any(name.endswith(".sv") for name in os.listdir(folder)):
            if not all(name.endswith("_pkg.sv") for name in os.listdir(folder) if name.endswith(".sv")):
                out.append(f"{unit:<10} not measured, no testbench compiles it")

    below = total[1] == 0 or total[0] < target * total[1] or total[2] < target * total[3]
    out.append(f"requirement {100 * target:.0f}% of lines and branches: {'not met' if below else 'met'}")

    with open(os.path.join(root, "files.txt"), "w") as detail:
        for source, row in file_rows:
            detail.write(
                f"{source} lines {row[0]}/{row[1]} {ratio(row[0], row[1]).strip()} "
                f"branches {row[2]}/{row[3]} {ratio(row[2], row[3]).strip()}\n"
            )
    with open(os.path.join(root, "summary.txt"), "w") as summary:
        summary.write("\n".join(out) + "\n")
    print("\n".join(out))
    return total[1] > 0


def read_exclusions(path):
    # one point a line: its name, then the reason it may show no hit
    exclusions = {}
    if not path:
        return exclusions
    with open(path) as text:
        for line in text:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            if not reason.strip():
                sys.exit(f"{path}: exclusion of {name} gives no reason")
            exclusions[name] = reason.strip()
    return exclusions


def cover_report(merged, exclusions, root):
    counts = collections.OrderedDict()
    for fields, count in read_points(merged):
        hierarchy = fields.get("h", "")
        if fields.get("t") != "user" or COVER_SCOPE not in hierarchy:
            continue
        name = hierarchy.split(COVER_SCOPE, 1)[1]
        counts[name] = counts.get(name, 0) + count

    out = [f"{'cover point':<32} {'hits':>10}"]
    unhit = []
    for name, count in counts.items():
        note = ""
        if count == 0 and name in exclusions:
            note = f"  excluded: {exclusions[name]}"
        elif count == 0:
            unhit.append(name)
            note = "  NOT HIT"
        out.append(f"{name:<32} {count:>10}{note}")
    for name, reason in exclusions.items():
        if name not in counts:
            out.append(f"{name:<32} {'-':>10}  not measured: {reason}")
    hit = sum(1 for count in counts.values() if count)
    out.append(f"cover points hit: {hit} of {len(counts)}, {len(unhit)} without a hit or an exclusion")
    with open(os.path.join(root, "cover.txt"), "w") as summary:
        summary.write("\n".join(out) + "\n")
    print("\n".join(out))
    return counts, unhit


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--top-tests", default="")
    parser.add_argument("--not-built", default="")
    parser.add_argument("--target", type=float, default=0.90)
    parser.add_argument("--checkers", default="")
    parser.add_argument("--exclusions", default="")
    parser.add_argument("--known-fail", default="")
    parser.add_argument("units", nargs="*")
    args = parser.parse_args()

    start = time.time()
    root = args.build
    not_built = args.not_built.split()
    units = [unit for unit in args.units if unit not in not_built]
    builds, jobs = plan(units, args.top_tests.split(), root)
    checkers = args.checkers.split()
    exclusions = read_exclusions(args.exclusions)
    known_fail = set(args.known_fail.split())
    os.makedirs(os.path.join(root, "obj"), exist_ok=True)
    os.makedirs(os.path.join(root, "run"), exist_ok=True)

    # build, and run each test as soon as its model is built
    failed = []
    threads = 2
    slots = threading.Semaphore(args.jobs)
    with concurrent.futures.ThreadPoolExecutor(max(1, args.jobs // threads)) as build_pool, \
            concurrent.futures.ThreadPoolExecutor(len(jobs) or 1) as run_pool:
        built = {}
        # the top-level model is the longest build and most runs wait for it
        order = sorted(builds.items(), key=lambda item: item[1]["top"] != TOP_BENCH)
        for name, sim in order:
            future = build_pool.submit(compile_one, sim, root, threads, checkers)
            future.add_done_callback(lambda done, name=name: announce_build(name, done.result(), failed))
            built[name] = concurrent.futures.Future()
            future.add_done_callback(lambda done, name=name: built[name].set_result(done.result()[0]))
        futures = [run_pool.submit(run_one, job, root, built, slots) for job in jobs]

        data = []
        for future in concurrent.futures.as_completed(futures):
            job, code, log, job_data = future.result()
            if code == 0:
                data += job_data
                print(f"ran {job['name']}", flush=True)
            elif job["name"] in known_fail:
                # a known failure counts no hits, and its lines are not taken either
                print(f"KNOWN FAIL {job['name']}, its coverage is left out, see {log}", flush=True)
            else:
                failed.append(f"run {job['name']}")
                print(f"RUN FAILED {job['name']}, see {log}", flush=True)
                subprocess.run(["tail", "-n", "15", log])
    print(f"runs done in {time.time() - start:.0f} s", flush=True)

    # merge and report
    merged = os.path.join(root, "coverage.dat")
    if os.path.exists(merged):
        os.remove(merged)
    if data:
        subprocess.run(["verilator_coverage", "--write", merged, *sorted(data)], check=True)
        subprocess.run(
            ["verilator_coverage", "--annotate", os.path.join(root, "annotated"), "--annotate-min", "1", merged],
            stdout=subprocess.DEVNULL,
            check=True,
        )
    if not os.path.exists(merged) or not report(merged, args.units, not_built, root, args.target):
        failed.append("no coverage data under rtl/")
    if checkers and os.path.exists(merged):
        counts, unhit = cover_report(merged, exclusions, root)
        if not counts:
            failed.append("no cover point data")
        if unhit:
            failed.append("cover points without a hit: " + " ".join(unhit))
    print(f"coverage done in {time.time() - start:.0f} s")

    if failed:
        print("failed: " + ", ".join(failed))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
