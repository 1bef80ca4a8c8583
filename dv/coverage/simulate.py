#!/usr/bin/env python3
import argparse
import fcntl
import hashlib
import os
import re
import shlex
import subprocess
import sys

FLAGS = [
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

# Models are compiled at -O1, because -Os takes minutes longer. A generated
# file of 4 MB or more is compiled at -O0, because gcc spends over ten minutes
# at -O1 on the order table testbench, whose test program becomes one
# coroutine of 150,000 lines, while the design's files keep -O1 for the runs.
LARGE_SOURCE = 4 << 20

# the testbench watchdogs end a hung run long before this
RUN_TIMEOUT = 1800


def model_name(top, filelist, params):
    name = f"{top}_{os.path.basename(filelist).removesuffix('.f')}"
    for param in params:
        name += "_" + re.sub(r"\W", "", param[2:]).lower()
    return name


def build(directory, top, filelist, params, extra, threads):
    # Verilator skips its own step when no source has changed, and make then
    # has nothing to do. The caller holds the model's lock. The log is
    # appended to, so the build stays in it after the runs that reuse it.
    log = directory + ".log"
    command = ["verilator", *FLAGS, "-j", str(threads), "--top-module", top]
    command += params + ["-f", filelist] + extra + ["-Mdir", directory, "-o", "sim"]
    with open(log, "a") as out:
        out.write(shlex.join(command) + "\n")
        out.flush()
        if subprocess.run(command, stdout=out, stderr=subprocess.STDOUT).returncode != 0:
            return log

        binary = os.path.join(directory, "sim")
        sources = [os.path.join(directory, name) for name in os.listdir(directory) if name.endswith((".cpp", ".h"))]
        if os.path.exists(binary) and all(os.path.getmtime(name) < os.path.getmtime(binary) for name in sources):
            return None

        # The large files are compiled first, with the precompiled header
        # built at -O0 as gcc requires. The header is then built again at -O1
        # for the other files, and make is told to keep the large objects.
        make = ["make", "-C", directory, "-f", f"V{top}.mk", "-j", str(threads), "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]
        header = os.path.join(directory, f"V{top}__pch.h.fast.gch")
        large = [os.path.basename(name)[:-4] + ".o" for name in sources
                 if name.endswith(".cpp") and os.path.getsize(name) >= LARGE_SOURCE]
        keep = [word for name in large for word in ("-o", name)]
        steps = [large + ["OPT_FAST=-O0"], keep + ["OPT_FAST=-O1"]] if large else [["OPT_FAST=-O1"]]
        for step in steps:
            if large and os.path.exists(header):
                os.remove(header)
            if subprocess.run(make + step, stdout=out, stderr=subprocess.STDOUT).returncode != 0:
                return log
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--models", required=True)
    parser.add_argument("--data", required=True)
    parser.add_argument("--filelist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--seed", required=True)
    parser.add_argument("--random-state", action="store_true")
    parser.add_argument("--build-options", default="")
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--build-only", action="store_true")
    parser.add_argument("extra", nargs=argparse.REMAINDER)
    args = parser.parse_args()

    # the test's own options: parameters of the top and plusargs
    params, plusargs = [], []
    for option in [word for word in args.extra if word != "--"]:
        if option.startswith("-G"):
            params.append(option)
        elif option.startswith("+"):
            plusargs.append(option)
        else:
            sys.exit(f"simulate.py: option {option} has no Verilator counterpart")

    directory = os.path.join(args.models, model_name(args.top, args.filelist, params))
    os.makedirs(args.models, exist_ok=True)

    def build_model():
        return build(directory, args.top, args.filelist, params, shlex.split(args.build_options), args.threads)

    # runs of one model wait here while another process builds it
    with open(directory + ".lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        failed_log = build_model()
    if failed_log:
        subprocess.run(["tail", "-n", "20", failed_log])
        sys.exit(f"simulate.py: model {directory} did not build, see {failed_log}")
    if args.build_only:
        return 0

    # one data file a run, named by its options, so a rerun replaces its own
    run_key = hashlib.sha1(shlex.join([directory, args.seed, str(args.random_state), *plusargs]).encode())
    os.makedirs(args.data, exist_ok=True)
    data = os.path.join(args.data, f"{os.path.basename(directory)}-{run_key.hexdigest()[:10]}.dat")
    if os.path.exists(data):
        os.remove(data)

    # Verilator draws the start value of every variable in the model, not
    # only of the module that the test names.
    command = [os.path.join(directory, "sim"), *plusargs]
    command += [f"+verilator+seed+{args.seed}", f"+verilator+coverage+file+{data}"]
    if args.random_state:
        command.append("+verilator+rand+reset+2")
    sys.stdout.flush()
    try:
        code = subprocess.run(command, timeout=RUN_TIMEOUT).returncode
    except subprocess.TimeoutExpired:
        sys.exit(f"simulate.py: run timed out after {RUN_TIMEOUT} s: {shlex.join(command)}")
    if code == 0 and not os.path.exists(data):
        sys.exit(f"simulate.py: the run wrote no coverage data: {shlex.join(command)}")
    return code


if __name__ == "__main__":
    sys.exit(main())
