#!/usr/bin/env python3
# Usage: run_tests.py OUTDIR [NAME_REGEX]
# Runs the rows of the test list, each distinct build once, and prints the
# closing count. Failures listed as known are reported apart and do not set
# the exit code.
import os
import re
import subprocess
import sys
import threading
import time

TEST_LIST = os.environ.get("TEST_LIST", "dv/tests.list")
KNOWN_LIST = os.environ.get("KNOWN_LIST", "dv/known_failures.list")
JOBS = max(1, int(os.environ.get("JOBS") or os.cpu_count()))
TIMEOUT = int(os.environ.get("TEST_TIMEOUT", "1200"))
BUILD_TIMEOUT = int(os.environ.get("BUILD_TIMEOUT", "3600"))
SIMULATOR = os.environ.get("TEST_SIMULATOR", "")
SIM_BATCH = os.environ.get("SIM_BATCH", "tools/sim_batch.sh")
VERILATOR_BUILDS = os.environ.get("VERILATOR_BUILDS", "build/verilator")
VERILATOR_JOBS = 2
# A Verilator row that passed in this earlier output directory, with the same
# command on a binary that has not been built again since, is taken from there.
REUSE = os.environ.get("VERILATOR_REUSE", "")

print_lock = threading.Lock()


class Row:
    def __init__(self, fields):
        self.name, self.simulator, self.filelist, self.top, self.seed, self.build = fields[:6]
        parameters = fields[6] if len(fields) > 6 else "-"
        items = [] if parameters == "-" else parameters.split(",")
        self.plusargs = [item for item in items if item.startswith("+")]
        self.parameters = ",".join(item for item in items if not item.startswith("+")) or "-"
        self.verdict = None
        self.seconds = None


class Group:
    def __init__(self, index, rows):
        self.index = index
        self.rows = rows
        first = rows[0]
        self.simulator = first.simulator
        self.filelist = first.filelist
        self.top = first.top
        self.seed = first.seed
        self.parameters = first.parameters
        # A Verilator build spends most of its time in one thread, so a group
        # of one row takes one job slot, and its C++ compile still runs on two.
        if self.simulator == "verilator":
            self.want = 1 if len(rows) == 1 else min(VERILATOR_JOBS, JOBS)
        else:
            self.want = min(len(rows), JOBS)


def read_rows(pattern):
    rows = []
    with open(TEST_LIST) as handle:
        for line in handle:
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            row = Row(fields)
            if re.search(pattern, row.name) and (not SIMULATOR or row.simulator == SIMULATOR):
                rows.append(row)
    return rows


def read_known():
    known = {}
    with open(KNOWN_LIST) as handle:
        for line in handle:
            fields = line.split(None, 1)
            if fields and not fields[0].startswith("#"):
                known[fields[0]] = fields[1].strip() if len(fields) > 1 else ""
    return known


# The simulator takes the seed with the compile, Verilator at run time.
def group_rows(rows):
    groups = {}
    for row in rows:
        key = (row.simulator, row.filelist, row.top, row.parameters)
        if row.simulator != "verilator":
            key += (row.seed,)
        groups.setdefault(key, []).append(row)
    return [Group(index, members) for index, members in enumerate(groups.values())]


def verdict_of(log, status):
    with open(log, errors="replace") as handle:
        text = handle.read()
    first_fail = re.search(r"^FAIL.*$", text, re.M)
    first_error = re.search(r"^(.*assertion failed.*|%Error.*|error.*)$", text, re.M | re.I)
    if status == 124:
        return f"TIMEOUT after {TIMEOUT} s"
    if status == 90:
        return "BUILD-ERROR"
    if first_fail:
        return "FAIL " + first_fail.group(0)
    if first_error:
        return "FAIL " + first_error.group(0)
    if status != 0:
        return f"FAIL exit code {status}"
    if re.search(r"^PASS", text, re.M):
        return "PASS"
    return "FAIL printed neither PASS nor FAIL"


def finish(outdir, row, status):
    row.verdict = verdict_of(f"{outdir}/{row.name}.log", status)
    with open(f"{outdir}/{row.name}.result", "w") as handle:
        handle.write(row.verdict + "\n")
    with print_lock:
        print(f"{row.name:<28} {row.verdict}  ({row.seconds:.0f} s)", flush=True)


# SIMULATOR GROUPS
def run_sim_group(outdir, group, jobs):
    workdir = f"{outdir}/work/group{group.index}"
    os.makedirs(workdir, exist_ok=True)
    with open(f"{workdir}/rows", "w") as handle:
        for row in group.rows:
            handle.write(" ".join([row.name] + row.plusargs) + "\n")
    command = ["bash", SIM_BATCH, workdir, group.filelist, group.top, group.seed,
               group.parameters, str(jobs), str(TIMEOUT)]
    start = time.time()
    subprocess.run(command, stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT)

    # A batch gives no time per row. Its rows start in order as runs end, so
    # each row's start is taken as the end that freed its job slot.
    finished = []
    for index in range(len(group.rows)):
        outputs = [f"{workdir}/batch/rows/{index}/{name}" for name in ("stdout", "stderr")]
        times = [os.path.getmtime(path) - start for path in outputs if os.path.exists(path)]
        finished.append(max(times) if times else time.time() - start)
    ends = sorted(finished)
    for index, row in enumerate(group.rows):
        begun = ends[index - jobs] if index >= jobs else 0.0
        row.seconds = max(0.0, finished[index] - begun)

    for row in group.rows:
        log = f"{workdir}/{row.name}.log"
        try:
            status = int(open(f"{workdir}/{row.name}.status").read())
            os.replace(log, f"{outdir}/{row.name}.log")
        except (OSError, ValueError):
            status = 1
            with open(f"{outdir}/{row.name}.log", "w") as handle:
                handle.write(f"no status from {SIM_BATCH}\n")
        finish(outdir, row, status)


# VERILATOR GROUPS
def build_key(group):
    name = re.sub(r"[^A-Za-z0-9_.=-]+", "_", f"{group.top}_{group.filelist}_{group.parameters}")
    return name.strip("_")


def run_verilator_group(outdir, group, jobs):
    builddir = f"{VERILATOR_BUILDS}/{build_key(group)}"
    build = ["bash", "scripts/verilator_build.sh", builddir, group.filelist, group.top, group.parameters]
    start = time.time()
    environment = dict(os.environ, VERILATOR_BUILD_JOBS=str(jobs))
    try:
        result = subprocess.run(build, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                timeout=BUILD_TIMEOUT, env=environment)
        build_log = result.stdout.decode(errors="replace")
        build_status = result.returncode
    except subprocess.TimeoutExpired:
        build_log = f"build still running after {BUILD_TIMEOUT} s\n"
        build_status = 90
    build_seconds = time.time() - start
    with print_lock:
        print(f"  build {builddir}: {build_seconds:.0f} s, exit {build_status}", flush=True)

    binary = f"{builddir}/obj/{group.top}"

    def run_row(row):
        log = f"{outdir}/{row.name}.log"
        workdir = f"{outdir}/work/{row.name}"
        os.makedirs(workdir, exist_ok=True)
        row_start = time.time()
        arguments = [f"+verilator+seed+{row.seed}", "+verilator+rand+reset+2"] + row.plusargs
        with open(f"{workdir}/arguments", "w") as handle:
            handle.write(" ".join(arguments) + "\n")
        if build_status == 0 and reuse_row(row, binary, arguments, outdir, workdir):
            row.seconds = time.time() - row_start
            finish(outdir, row, 0)
            return
        with open(log, "w") as handle:
            handle.write(build_log)
            if build_status != 0:
                status = 90
            else:
                command = [binary, f"+verilator+coverage+file+{workdir}/coverage.dat"] + arguments
                handle.write("+ " + " ".join(command) + "\n")
                handle.flush()
                try:
                    status = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT,
                                            timeout=TIMEOUT).returncode
                except subprocess.TimeoutExpired:
                    status = 124
        row.seconds = time.time() - row_start
        finish(outdir, row, status)

    threads = []
    for row in group.rows:
        while len([thread for thread in threads if thread.is_alive()]) >= jobs:
            time.sleep(0.2)
        thread = threading.Thread(target=run_row, args=(row,))
        thread.start()
        threads.append(thread)
    for thread in threads:
        thread.join()


def reuse_row(row, binary, arguments, outdir, workdir):
    if not REUSE:
        return False
    earlier = f"{REUSE}/work/{row.name}"
    try:
        with open(f"{REUSE}/{row.name}.result") as handle:
            passed = handle.read().strip() == "PASS"
        with open(f"{earlier}/arguments") as handle:
            same = handle.read().split() == arguments
        fresh = os.path.getmtime(f"{earlier}/coverage.dat") > os.path.getmtime(binary)
    except OSError:
        return False
    if not (passed and same and fresh):
        return False
    subprocess.run(["cp", f"{earlier}/coverage.dat", f"{workdir}/coverage.dat"], check=True)
    with open(f"{REUSE}/{row.name}.log") as source, open(f"{outdir}/{row.name}.log", "w") as log:
        log.write(f"+ taken from the passing run in {REUSE}\n")
        log.write(source.read())
    return True


# SCHEDULE
# Groups start in list order once enough job slots are free: Verilator builds
# first because they are the longest, then the largest simulator batches.
def schedule(outdir, groups):
    order = sorted(groups, key=lambda group: (group.simulator != "verilator", -len(group.rows)))
    free = JOBS
    condition = threading.Condition()

    def run(group):
        nonlocal free
        try:
            if group.simulator == "verilator":
                run_verilator_group(outdir, group, min(VERILATOR_JOBS, JOBS))
            elif group.simulator == "sim":
                run_sim_group(outdir, group, group.want)
            else:
                for row in group.rows:
                    with open(f"{outdir}/{row.name}.log", "w") as handle:
                        handle.write(f"unknown simulator {row.simulator}\n")
                    row.seconds = 0
                    finish(outdir, row, 1)
        finally:
            with condition:
                free += group.want
                condition.notify_all()

    threads = []
    for group in order:
        with condition:
            condition.wait_for(lambda: free >= group.want)
            free -= group.want
        thread = threading.Thread(target=run, args=(group,))
        thread.start()
        threads.append(thread)
    for thread in threads:
        thread.join()


def main():
    outdir = sys.argv[1]
    pattern = sys.argv[2] if len(sys.argv) > 2 else "."
    subprocess.run(["rm", "-rf", outdir], check=True)
    os.makedirs(outdir)

    rows = read_rows(pattern)
    if not rows:
        print(f"no test matches '{pattern}' in {TEST_LIST}")
        print("0 passed, 1 failed")
        return 1
    groups = group_rows(rows)
    print(f"running {len(rows)} tests of {TEST_LIST} in {len(groups)} builds on {JOBS} jobs",
          flush=True)
    start = time.time()
    schedule(outdir, groups)

    # SUMMARY
    known = read_known()
    passed = failed = known_failed = 0
    print("\nSUMMARY")
    for row in rows:
        verdict = row.verdict or "FAIL no result"
        reason = known.get(row.name)
        if verdict == "PASS":
            passed += 1
            if reason is not None:
                print(f"FIXED {row.name}: listed as known, now passes")
        elif reason is not None:
            known_failed += 1
            print(f"KNOWN-FAIL {row.name}: {reason}")
        else:
            failed += 1
            print(f"FAIL {row.name}: {verdict} (log {outdir}/{row.name}.log)")

    with open(f"{outdir}/durations", "w") as handle:
        for row in sorted(rows, key=lambda row: -(row.seconds or 0)):
            handle.write(f"{row.name} {row.seconds or 0:.1f}\n")
    print(f"wall time {time.time() - start:.0f} s, times per row in {outdir}/durations")

    # The closing line counts the failures that fail the run. A listed failure
    # is reported on its own line just above it.
    if known_failed:
        print(f"known failures: {known_failed} failed as listed in {KNOWN_LIST}, not counted below")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
