#!/usr/bin/env python3
# Usage: run_tests.py OUTDIR [NAME_REGEX]
# Runs the rows of the test list, each distinct build once, and prints the
# closing count. A row of the known-failure list that misses its listed
# targets and nothing else is reported apart and does not set the exit code.
import heapq
import os
import re
import signal
import subprocess
import sys
import threading
import time

TEST_LIST = os.environ.get("TEST_LIST", "dv/tests.list")
KNOWN_LIST = os.environ.get("KNOWN_LIST", "dv/known_failures.list")
SECONDS_LIST = os.environ.get("SECONDS_LIST", "dv/test_seconds.list")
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
# TEST_SEEDS=N runs every row on N further seeds instead, and the large
# build's top-level rows on TEST_SEEDS_LARGE of them.
SEEDS = int(os.environ.get("TEST_SEEDS") or 0)
SEEDS_LARGE = int(os.environ.get("TEST_SEEDS_LARGE") or SEEDS)
SEED_STEP = 100

# Estimates for rows and builds that the seconds list does not name.
GUESS_ROW = 60.0
GUESS_BUILD = 30.0

print_lock = threading.Lock()
running_groups = set()


class Row:
    def __init__(self, fields):
        self.name, self.simulator, self.filelist, self.top, self.seed, self.build = fields[:6]
        parameters = fields[6] if len(fields) > 6 else "-"
        items = [] if parameters == "-" else parameters.split(",")
        self.plusargs = [item for item in items if item.startswith("+")]
        self.parameters = ",".join(item for item in items if not item.startswith("+")) or "-"
        self.base = self.name
        self.verdict = None
        self.status = None
        self.seconds = None
        self.cpu = None
        self.reused = False
        self.estimate = GUESS_ROW

    # The model self-tests take their seed as a plusarg, every other testbench
    # from the simulator.
    def arguments(self):
        return self.plusargs + [f"+seed={self.seed}"]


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


# TEST_LIST may name several lists, separated by spaces.
def read_rows(pattern):
    rows = []
    for path in TEST_LIST.split():
        with open(path) as handle:
            for line in handle:
                fields = line.split()
                if not fields or fields[0].startswith("#"):
                    continue
                row = Row(fields)
                if re.search(pattern, row.name) and (not SIMULATOR or row.simulator == SIMULATOR):
                    rows.append(row)
    return rows


# Each row again on further seeds, none of them a seed of the list.
def seed_rows(rows):
    swept = []
    for row in rows:
        count = SEEDS_LARGE if row.build == "large" else SEEDS
        for step in range(1, count + 1):
            copy = Row([row.name, row.simulator, row.filelist, row.top, row.seed, row.build, "-"])
            copy.plusargs = list(row.plusargs)
            copy.parameters = row.parameters
            copy.seed = str(int(row.seed) + SEED_STEP * step)
            copy.name = f"{row.name}_seed{copy.seed}"
            copy.base = row.name
            swept.append(copy)
    return swept


def read_pairs(path):
    pairs = {}
    if not os.path.exists(path):
        return pairs
    with open(path) as handle:
        for line in handle:
            fields = line.split(None, 1)
            if fields and not fields[0].startswith("#"):
                pairs[fields[0]] = fields[1].strip() if len(fields) > 1 else ""
    return pairs


# Each row of the known-failure list names the targets that its row may miss,
# separated by commas, and then the reason. A line without them is an error.
def read_known(path):
    known = {}
    malformed = []
    for name, rest in read_pairs(path).items():
        fields = rest.split(None, 1)
        if not fields or not re.fullmatch(r"\w+(,\w+)*", fields[0]):
            malformed.append(name)
            continue
        known[name] = set(fields[0].split(","))
    return known, malformed


def read_seconds():
    seconds = {}
    for name, value in read_pairs(SECONDS_LIST).items():
        try:
            seconds[name] = float(value.split()[0])
        except (ValueError, IndexError):
            pass
    return seconds


# The simulator builds once per file list, top and parameters, and takes the
# seed of each row with the run. A random start state is drawn from the seed
# at build time, so those rows build once per seed.
def group_rows(rows):
    groups = {}
    for row in rows:
        key = (row.simulator, row.filelist, row.top, row.parameters)
        if row.simulator == "sim" and "RANDOM_START=" in row.parameters:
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


# KNOWN FAILURES
# A target check prints the tag, the target's name and its figure on an error
# line. A listed row counts as known only when it ran to its closing line,
# every error line of its log is such a line naming a listed target, and the
# closing count of failed checks equals the number of those lines. A time-out,
# a build error, a crash or any other error line fails it as any other row.
TARGET_LINE = re.compile(r"TARGET-MISS (\w+): (.*)$")
ERROR_LINE = re.compile(r"^\s*(FAIL|ERROR|FATAL|batch record)|%Error|%Fatal|assertion failed", re.I)
CLOSING_LINE = re.compile(r"^FAIL( \S+)?: (\d+) (of \d+ checks failed|errors)$")


def listed_misses(log, status, allowed):
    if status == 124:
        return None, f"TIMEOUT after {TIMEOUT} s"
    if status == 90:
        return None, "BUILD-ERROR"
    if status not in (0, 1):
        return None, f"exit code {status}"
    misses = []
    closing = []
    with open(log, errors="replace") as handle:
        for line in handle:
            line = line.rstrip("\n")
            if not ERROR_LINE.search(line):
                continue
            tagged = TARGET_LINE.search(line)
            if CLOSING_LINE.match(line):
                closing.append(int(CLOSING_LINE.match(line).group(2)))
            elif tagged and tagged.group(1) in allowed:
                misses.append(f"{tagged.group(1)} ({tagged.group(2)})")
            else:
                return None, f"not a listed target: {line.strip()}"
    if len(closing) != 1:
        return None, f"{len(closing)} closing lines, not one"
    if not misses or closing[0] != len(misses):
        return None, f"{closing[0]} failed checks, {len(misses)} of them listed target misses"
    return misses, None


def finish(outdir, row, status):
    row.status = status
    row.verdict = verdict_of(f"{outdir}/{row.name}.log", status)
    with open(f"{outdir}/{row.name}.result", "w") as handle:
        handle.write(row.verdict + "\n")
    with print_lock:
        print(f"{row.name:<28} {row.verdict}  ({row.seconds:.0f} s, {row.cpu:.0f} s CPU)", flush=True)


# Runs a command in a process group of its own, so that a time-out ends all of
# it, and returns the exit status, wall seconds and CPU seconds of the whole tree.
def run_command(command, output, timeout, environment=None):
    start = time.time()
    process = subprocess.Popen(command, stdout=output, stderr=subprocess.STDOUT,
                               env=environment, start_new_session=True)
    expired = threading.Event()

    def expire():
        expired.set()
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    running_groups.add(process.pid)
    timer = threading.Timer(timeout, expire)
    timer.start()
    _, wait_status, usage = os.wait4(process.pid, 0)
    timer.cancel()
    running_groups.discard(process.pid)
    process.returncode = os.waitstatus_to_exitcode(wait_status)
    status = 124 if expired.is_set() else process.returncode
    return status, time.time() - start, usage.ru_utime + usage.ru_stime


# SIMULATOR BATCHES
# A batch runs its rows one after another on one compile.
def run_sim_batch(outdir, group, rows, label):
    workdir = f"{outdir}/work/{label}"
    os.makedirs(workdir, exist_ok=True)
    with open(f"{workdir}/rows", "w") as handle:
        for row in rows:
            handle.write(" ".join([row.name, row.seed] + row.arguments()) + "\n")
    command = ["bash", SIM_BATCH, workdir, group.filelist, group.top, group.seed,
               group.parameters, "1", str(TIMEOUT)]
    start = time.time()
    _, wall, cpu = run_command(command, subprocess.DEVNULL, TIMEOUT * len(rows) + 600)

    # A batch gives no time per row. Its rows run in order, so each row's
    # start is taken as the end of the one before, and the batch's CPU time
    # is shared out by wall time.
    begun = 0.0
    for index, row in enumerate(rows):
        outputs = [f"{workdir}/batch/rows/{index}/{name}" for name in ("stdout", "stderr")]
        times = [os.path.getmtime(path) - start for path in outputs if os.path.exists(path)]
        ended = max(times) if times else time.time() - start
        row.seconds = max(0.0, ended - begun)
        begun = max(begun, ended)
    total = sum(row.seconds for row in rows) or 1.0
    for row in rows:
        row.cpu = cpu * row.seconds / total

    for row in rows:
        log = f"{workdir}/{row.name}.log"
        try:
            status = int(open(f"{workdir}/{row.name}.status").read())
            os.replace(log, f"{outdir}/{row.name}.log")
        except (OSError, ValueError):
            status = 1
            with open(f"{outdir}/{row.name}.log", "w") as handle:
                handle.write(f"no status from {SIM_BATCH}\n")
        finish(outdir, row, status)


# VERILATOR BUILDS AND RUNS
def build_key(group):
    name = re.sub(r"[^A-Za-z0-9_.=-]+", "_", f"{group.top}_{group.filelist}_{group.parameters}")
    return name.strip("_")


class VerilatorBuild:
    def __init__(self, group):
        self.group = group
        self.key = build_key(group)
        self.dir = f"{VERILATOR_BUILDS}/{self.key}"
        self.binary = f"{self.dir}/obj/{group.top}"
        self.log = ""
        self.status = None
        self.cpu = 0.0

    def run(self):
        command = ["bash", "scripts/verilator_build.sh", self.dir, self.group.filelist,
                   self.group.top, self.group.parameters]
        # A testbench compiled without optimization built three times faster
        # (tb_hsl_seq: 53 s of CPU against 182 s) and ran seven times slower,
        # which is a few seconds for a unit row. The top-level tests run for
        # minutes, so their build keeps -O1.
        optimize = "-O1" if self.group.top == "top_tests" else "-O0"
        environment = dict(os.environ, VERILATOR_BUILD_JOBS=str(min(VERILATOR_JOBS, JOBS)),
                           VERILATOR_OPT_FAST=optimize)
        log_path = f"{self.dir}.runner.log"
        os.makedirs(os.path.dirname(log_path), exist_ok=True)
        with open(log_path, "w") as handle:
            self.status, wall, self.cpu = run_command(command, handle, BUILD_TIMEOUT, environment)
        with open(log_path, errors="replace") as handle:
            self.log = handle.read()
        if self.status == 124:
            self.log += f"build still running after {BUILD_TIMEOUT} s\n"
            self.status = 90
        with print_lock:
            print(f"  build {self.dir}: {wall:.0f} s, {self.cpu:.0f} s CPU, exit {self.status}",
                  flush=True)


def run_verilator_row(outdir, build, row):
    log = f"{outdir}/{row.name}.log"
    workdir = f"{outdir}/work/{row.name}"
    os.makedirs(workdir, exist_ok=True)
    start = time.time()
    arguments = [f"+verilator+seed+{row.seed}", "+verilator+rand+reset+2"] + row.arguments()
    with open(f"{workdir}/arguments", "w") as handle:
        handle.write(" ".join(arguments) + "\n")
    if build.status == 0 and reuse_row(row, build.binary, arguments, outdir, workdir):
        row.seconds = time.time() - start
        row.cpu = 0.0
        row.reused = True
        finish(outdir, row, 0)
        return
    with open(log, "w") as handle:
        handle.write(build.log)
        row.cpu = 0.0
        if build.status != 0:
            status = 90
        else:
            command = [build.binary, f"+verilator+coverage+file+{workdir}/coverage.dat"] + arguments
            handle.write("+ " + " ".join(command) + "\n")
            handle.flush()
            status, _, row.cpu = run_command(command, handle, TIMEOUT)
    row.seconds = time.time() - start
    finish(outdir, row, status)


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


def fail_unknown(outdir, row):
    with open(f"{outdir}/{row.name}.log", "w") as handle:
        handle.write(f"unknown simulator {row.simulator}\n")
    row.seconds = row.cpu = 0.0
    finish(outdir, row, 1)


# SCHEDULE
# Every task takes one job slot: a Verilator build, one Verilator run, or one
# batch of simulator rows. The task with the longest expected path to its end
# starts first, so the longest rows and the builds that many rows wait for
# begin at once and short rows fill the slots behind them. Simulator rows of
# one build are put into batches of up to half the longest row, so that a
# short row does not pay for a compile of its own.
class Scheduler:
    def __init__(self, outdir):
        self.outdir = outdir
        self.ready = []
        self.count = 0
        self.running = 0
        self.condition = threading.Condition()

    # Among tasks of equal length, one long row goes before a batch of short
    # rows, whose lengths are more often guesses.
    def add(self, priority, work, rows=1):
        with self.condition:
            heapq.heappush(self.ready, (-priority, rows, self.count, work))
            self.count += 1
            self.condition.notify_all()

    def run(self):
        threads = []
        while True:
            with self.condition:
                self.condition.wait_for(
                    lambda: (self.ready and self.running < JOBS) or (not self.ready and not self.running))
                if not self.ready:
                    break
                *_, work = heapq.heappop(self.ready)
                self.running += 1
            thread = threading.Thread(target=self.task, args=(work,))
            thread.start()
            threads.append(thread)
        for thread in threads:
            thread.join()

    def task(self, work):
        try:
            work()
        finally:
            with self.condition:
                self.running -= 1
                self.condition.notify_all()


def plan(scheduler, groups, seconds, builds):
    outdir = scheduler.outdir
    sim_total = sum(row.estimate for group in groups if group.simulator == "sim" for row in group.rows)
    longest = max((row.estimate for group in groups for row in group.rows), default=GUESS_ROW)
    batch_limit = max(60.0, min(longest / 2, sim_total / (4 * JOBS)))

    for group in groups:
        if group.simulator == "verilator":
            build = VerilatorBuild(group)
            builds.append(build)
            build_estimate = seconds.get(f"build/{build.key}", GUESS_BUILD)
            rows = sorted(group.rows, key=lambda row: -row.estimate)

            def build_then_rows(build=build, rows=rows):
                build.run()
                for row in rows:
                    scheduler.add(row.estimate,
                                  lambda row=row, build=build: run_verilator_row(outdir, build, row))

            # A build waited for by many rows counts their work spread over the slots.
            work = sum(row.estimate for row in rows) / JOBS
            scheduler.add(build_estimate + max(rows[0].estimate, work), build_then_rows)
        elif group.simulator == "sim":
            batches = []
            for row in sorted(group.rows, key=lambda row: -row.estimate):
                if batches and batches[-1][0] + row.estimate <= batch_limit:
                    batches[-1][0] += row.estimate
                    batches[-1][1].append(row)
                else:
                    batches.append([row.estimate, [row]])
            for number, (estimate, rows) in enumerate(batches):
                label = f"group{group.index}_{number}"
                scheduler.add(estimate,
                              lambda group=group, rows=rows, label=label:
                              run_sim_batch(outdir, group, rows, label), len(rows))
        else:
            for row in group.rows:
                scheduler.add(0, lambda row=row: fail_unknown(outdir, row))


# Every run is in a process group of its own, so a stopped runner ends them.
def stop(number, frame):
    for group in list(running_groups):
        try:
            os.killpg(group, signal.SIGKILL)
        except ProcessLookupError:
            pass
    os._exit(128 + number)


def main():
    signal.signal(signal.SIGTERM, stop)
    signal.signal(signal.SIGINT, stop)
    signal.signal(signal.SIGHUP, stop)
    outdir = sys.argv[1]
    pattern = sys.argv[2] if len(sys.argv) > 2 else "."
    subprocess.run(["rm", "-rf", outdir], check=True)
    os.makedirs(outdir)

    rows = read_rows(pattern)
    if SEEDS:
        rows = seed_rows(rows)
    if not rows:
        print(f"no test matches '{pattern}' in {TEST_LIST}")
        print("0 passed, 1 failed")
        return 1
    seconds = read_seconds()
    for row in rows:
        row.estimate = seconds.get(row.base, GUESS_ROW)
    groups = group_rows(rows)
    print(f"running {len(rows)} tests of {TEST_LIST} in {len(groups)} builds on {JOBS} jobs",
          flush=True)
    start = time.time()
    scheduler = Scheduler(outdir)
    builds = []
    plan(scheduler, groups, seconds, builds)
    scheduler.run()

    # SUMMARY
    known, malformed = read_known(KNOWN_LIST)
    passed = failed = known_failed = 0
    print("\nSUMMARY")
    for name in malformed:
        failed += 1
        print(f"FAIL {KNOWN_LIST}: the line of {name} names no target")
    for row in rows:
        verdict = row.verdict or "FAIL no result"
        log = f"{outdir}/{row.name}.log"
        allowed = known.get(row.base)
        if verdict == "PASS":
            passed += 1
            if allowed is not None and not SEEDS:
                print(f"FIXED {row.name}: listed as known, now passes")
            continue
        if allowed is None:
            failed += 1
            print(f"FAIL {row.name}: {verdict} (log {log})")
            continue
        misses, problem = (None, "no result") if row.status is None else \
            listed_misses(log, row.status, allowed)
        if misses:
            known_failed += 1
            print(f"KNOWN-FAIL {row.name}: missed {'; '.join(misses)}")
        else:
            failed += 1
            print(f"FAIL {row.name}: {problem}, not the listed miss of "
                  f"{','.join(sorted(allowed))} alone (log {log})")

    # CPU seconds of every row and build, in the form of the seconds list.
    cpu_total = sum(row.cpu or 0 for row in rows) + sum(build.cpu for build in builds)
    with open(f"{outdir}/durations", "w") as handle:
        handle.write(f"# CPU seconds of make test rows and Verilator builds, {JOBS} jobs\n")
        for build in builds:
            handle.write(f"build/{build.key} {build.cpu:.1f}\n")
        # A row taken from an earlier run has no figure of its own.
        for row in sorted(rows, key=lambda row: -(row.cpu or 0)):
            if not row.reused:
                handle.write(f"{row.name} {row.cpu or 0:.1f} {row.seconds or 0:.1f}\n")
    print(f"wall time {time.time() - start:.0f} s, {cpu_total / 60:.1f} CPU-minutes, "
          f"CPU seconds per row and build in {outdir}/durations")

    # The closing line counts the failures that fail the run. A listed failure
    # is reported on its own line just above it.
    if known_failed:
        print(f"known failures: {known_failed} failed as listed in {KNOWN_LIST}, not counted below")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
