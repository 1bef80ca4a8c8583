#!/usr/bin/env python3
import argparse
import collections
import glob
import os
import re
import shutil
import subprocess
import sys

TARGET = 0.90


def read_exclusions(path):
    # one entry a line: a cover point or rtl/FILE:LINE, then its reason
    exclusions = {}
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


def read_points(path):
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="latin-1") as data:
        for text in data:
            match = pattern.match(text.rstrip("\n"))
            if match:
                fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
                points.append((fields, int(match.group(2))))
    return points


def line_set(text):
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def tally(points, excluded):
    # A source line or branch counts once however many instances and
    # parameter sets compile it.
    lines = collections.defaultdict(collections.Counter)
    branches = collections.defaultdict(collections.Counter)
    for fields, count in points:
        source = fields.get("f", "")
        if not source.startswith("rtl/"):
            continue
        if fields.get("t") == "line":
            for number in line_set(fields.get("S", fields.get("l", ""))):
                if f"{source}:{number}" not in excluded:
                    lines[source][number] += count
        elif fields.get("t") == "branch" and f"{source}:{fields.get('l')}" not in excluded:
            branches[source][(fields.get("l"), fields.get("n"), fields.get("o"))] += count
    return lines, branches


def ratio(hit, total):
    return f"{100.0 * hit / total:5.1f}%" if total else "    -"


def code_report(lines, branches, root):
    rows = collections.defaultdict(lambda: [0, 0, 0, 0])
    with open(os.path.join(root, "files.txt"), "w") as detail:
        for source in sorted(set(lines) | set(branches)):
            row = [sum(1 for count in lines[source].values() if count), len(lines[source]),
                   sum(1 for count in branches[source].values() if count), len(branches[source])]
            detail.write(f"{source} lines {row[0]}/{row[1]} {ratio(row[0], row[1]).strip()} "
                         f"branches {row[2]}/{row[3]} {ratio(row[2], row[3]).strip()}\n")
            unit = source.split("/")[1]
            rows[unit] = [a + b for a, b in zip(rows[unit], row)]
    rows["total"] = [sum(column) for column in zip(*rows.values())] if rows else [0, 0, 0, 0]

    out = [f"{'unit':<10} {'lines':>13} {'':>6} {'branches':>13} {'':>6}"]
    for unit, (hit_lines, all_lines, hit_branches, all_branches) in rows.items():
        out.append(f"{unit:<10} {hit_lines:>6}/{all_lines:<6} {ratio(hit_lines, all_lines)} "
                   f"{hit_branches:>6}/{all_branches:<6} {ratio(hit_branches, all_branches)}")
    return out, rows


def cover_report(points, sources, exclusions):
    declared = []
    crosses = []
    for source in sources:
        with open(source) as text:
            body = text.read()
        declared += re.findall(r"`VQ_COVER\(\s*(\w+)|^\s*(\w+)\s*:\s*cover\s+property", body, re.M)
        crosses += re.findall(r"^\s*(\w+)\s*:\s*cross\b", body, re.M)
    declared = [macro or plain for macro, plain in declared]
    counts = collections.Counter()
    bins = collections.defaultdict(collections.Counter)
    for fields, count in points:
        if fields.get("f") not in sources:
            continue
        if fields.get("t") == "user":
            counts[fields.get("h", "").rsplit(".", 1)[-1]] += count
        elif fields.get("t") == "covergroup" and fields.get("cross"):
            # the hierarchy ends in the cross and then the bin
            name = fields.get("h", "")[:-len(fields.get("bin", "")) - 1].rsplit(".", 1)[-1]
            bins[name][fields.get("bin")] += count

    out = [f"{'cover point':<32} {'hits':>10}"]
    problems = []
    for name in declared:
        note = ""
        if name not in counts:
            note = "  NO DATA"
            problems.append(f"{name} has no coverage data")
        elif counts[name] == 0 and name in exclusions:
            note = f"  excluded: {exclusions[name]}"
        elif counts[name] == 0:
            note = "  NOT HIT"
            problems.append(f"{name} has no hit")
        out.append(f"{name:<32} {counts.get(name, '-'):>10}{note}")

    # a cross is hit when every one of its bins is
    for name in crosses:
        missed = sorted(bin_name for bin_name, count in bins[name].items() if count == 0)
        note = f"  {len(bins[name]) - len(missed)} of {len(bins[name])} bins"
        if not bins[name]:
            note = "  NO DATA"
            problems.append(f"{name} has no coverage data")
        elif missed and name in exclusions:
            note += f", excluded: {exclusions[name]}"
        elif missed:
            note += ", NOT HIT: " + " ".join(missed)
            problems.append(f"{name} misses {len(missed)} bins")
        out.append(f"{name:<32} {sum(bins[name].values()):>10}{note}")

    stray = sorted(set(counts) - set(declared))
    problems += [f"{name} has data but no declaration" for name in stray]
    for name, reason in exclusions.items():
        if ":" not in name and name not in declared and name not in crosses:
            out.append(f"{name:<32} {'-':>10}  excluded, not measured: {reason}")
    if not declared:
        problems.append("no cover property declared")
    hit = sum(1 for name in declared if counts[name])
    out.append(f"cover properties hit: {hit} of {len(declared)}")
    if crosses:
        whole = sum(1 for name in crosses if bins[name] and all(bins[name].values()))
        out.append(f"cover crosses with every bin hit: {whole} of {len(crosses)}")
    return out, problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--tests", required=True)
    parser.add_argument("--known-fail", default="")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-sources", required=True)
    args = parser.parse_args()
    root = args.build
    known_fail = set(args.known_fail.split())
    exclusions = read_exclusions(args.exclusions)
    failed = []

    # results of the test runs; a known failure counts no line, branch or hit
    data = []
    for test in args.tests.split():
        rc_file = os.path.join(root, "log", f"{test}.rc")
        log = os.path.join(root, "log", f"{test}.log")
        folder = os.path.join(root, "verilator", "data", test)
        rc = open(rc_file).read().strip() if os.path.exists(rc_file) else "none"
        files = sorted(glob.glob(os.path.join(folder, "*.dat")))
        if rc != "0" and test in known_fail:
            print(f"KNOWN FAIL {test}, its coverage is left out, see {log}")
            shutil.rmtree(folder, ignore_errors=True)
        elif rc != "0":
            failed.append(f"{test} failed" if rc != "none" else f"{test} did not run")
            print(f"FAIL {test}, see {log}")
            subprocess.run(["tail", "-n", "15", log])
        elif not files:
            failed.append(f"{test} wrote no coverage data")
        else:
            data += files
    if not data:
        print("failed: no coverage data")
        return 1

    # merge and annotate
    merged = os.path.join(root, "coverage.dat")
    subprocess.run(["verilator_coverage", "--write", merged, *data], check=True)
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(root, "annotated"), "--annotate-min", "1",
                    merged], stdout=subprocess.DEVNULL, check=True)
    points = read_points(merged)

    # line and branch figures of the RTL
    lines, branches = tally(points, exclusions)
    out, rows = code_report(lines, branches, root)
    total = rows["total"]
    if total[1] == 0 or total[3] == 0:
        failed.append("no line or no branch point under rtl/")
    elif total[0] < TARGET * total[1] or total[2] < TARGET * total[3]:
        failed.append(f"line or branch coverage below {100 * TARGET:.0f}%")
    for unit in sorted(os.listdir("rtl")):
        designs = [name for name in glob.glob(f"rtl/{unit}/*.sv") if not name.endswith("_pkg.sv")]
        if designs and unit not in rows:
            out.append(f"{unit:<10} not measured, no test compiles it")
            failed.append(f"rtl/{unit} not measured")
    for name, reason in exclusions.items():
        if ":" in name:
            out.append(f"excluded {name}: {reason}")

    # cover points of the test plan
    cover, problems = cover_report(points, args.cover_sources.split(), exclusions)
    failed += problems

    with open(os.path.join(root, "summary.txt"), "w") as summary:
        summary.write("\n".join(out) + "\n")
    with open(os.path.join(root, "cover.txt"), "w") as summary:
        summary.write("\n".join(cover) + "\n")
    print("\n".join(out + cover))
    if failed:
        print("failed: " + ", ".join(failed))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
