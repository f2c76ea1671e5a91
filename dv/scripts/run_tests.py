#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# run_tests.py : build and run the Verilator test lists
# ----------------------------------------------------------------------------
"""Build and run the self-checking tests named in dv/tb/*/tests.list.

A list line is ``name key=value ...`` with the keys

  top     testbench top module
  f       file list passed to Verilator with -f
  args    extra Verilator arguments (quoted), of which each -MAKEFLAGS
          value, such as OPT_FAST=-O1, also goes to the model's make and
          overrides the default of -O0 for OPT_FAST, OPT_SLOW and OPT_GLOBAL
  plus    run-time plusargs (quoted)
  pre     command run first in the test's run folder (quoted)
  post    command run last in the run folder, a check that must exit 0 (quoted)
  timeout wall-clock limit in seconds (default 900)
  known   reason, when the test is a listed known issue
  group   "long" for a long measurement (make test-long), "full" for a
          large-build case outside the per-landing run (make test-full)

Without a group option the tests without a group key run. --group NAME runs
one group and --all runs every test of every group. --build-only verilates
and compiles the models of the chosen tests and runs no simulation. --plus
adds plusargs to every simulation, as the mutant runs add +stop_on_fail to
end a simulation at its first failing check, and does not change the build.
--coverage builds every model with line, branch and user coverage in
build/cov in place of build/test, and each simulation writes coverage.dat
into its run folder, which make coverage merges.

Tests with the same top, f and args share one Verilator model, built once.
A model whose sources and arguments have not changed since its last
verilation in this build folder is neither verilated nor compiled again.
Tests that also share pre, plus and timeout share one simulation, since the
seed is common, and each then runs its own post command on its output.

Verilation, C++ compiles and simulations share job slots through a make
jobserver, the calling make's when it runs with -j and otherwise one of -j
slots, so a large model compiles on every slot the small tests leave free.
Each run keeps one slot of its own and takes the others from the pipe.
Work with the longest time limit starts first, and among simulations the
one that took longest in an earlier run in this build folder, whose
processor seconds are kept in build/test/durations.tsv.

Each verilation, compile, pre command, simulation and post command is timed
in wall and processor seconds, and the times go to build/test/times.tsv and,
summed per build key and per simulation, to build/test/times.txt. The C++
compiles go through ccache when it is on the path, with its cache in
build/ccache unless CCACHE_DIR is set.

A test passes when its simulation exits 0, prints TEST PASSED and prints
no TEST FAILED and no Verilator error, and its post command exits 0. A
known-issue test is run and reported on its own line and does not count
towards the failures.
"""

import argparse
import fcntl
import hashlib
import heapq
import itertools
import os
import pathlib
import queue
import re
import select
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
BUILD = ROOT / "build" / "test"

COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]

VERILATOR_FLAGS = [
    "--cc",
    "--exe",
    "--main",
    "--timing",
    "--assert",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "-O2",
    "--output-split", "20000",
    "--output-groups", "32",
    "--skip-identical",
]


# The unit simulations take seconds, against minutes of C++ compile at the
# -Os of the Verilator makefile, so every model compiles with -O0 unless its
# -MAKEFLAGS arguments choose otherwise, as the top-level testbenches do
MAKE_DEFAULTS = ["OPT_FAST=-O0", "OPT_SLOW=-O0", "OPT_GLOBAL=-O0"]

GROUPS = ("long", "full")


def parse_lists(pattern, group):
    tests = []
    for path in sorted(ROOT.glob("dv/tb/*/tests.list")):
        for number, raw in enumerate(path.read_text().splitlines(), 1):
            line = raw.split("#", 1)[0].strip() if not raw.lstrip().startswith("#") else ""
            if not line:
                continue
            words = shlex.split(line)
            test = {"name": words[0], "list": f"{path.relative_to(ROOT)}:{number}"}
            for word in words[1:]:
                if "=" not in word:
                    sys.exit(f"{test['list']}: cannot parse '{word}'")
                key, value = word.split("=", 1)
                if key not in ("top", "f", "args", "plus", "pre", "post", "timeout", "known", "group"):
                    sys.exit(f"{test['list']}: unknown key '{key}'")
                test[key] = value
            for key in ("top", "f"):
                if key not in test:
                    sys.exit(f"{test['list']}: missing '{key}'")
            if test.get("group", "") not in ("", *GROUPS):
                sys.exit(f"{test['list']}: unknown group '{test['group']}'")
            if group != "all" and test.get("group", "") != group:
                continue
            if pattern is None or re.search(pattern, test["name"]):
                tests.append(test)
    names = [t["name"] for t in tests]
    duplicated = {n for n in names if names.count(n) > 1}
    if duplicated:
        sys.exit(f"duplicated test names: {sorted(duplicated)}")
    return tests


def build_key(test):
    text = "|".join([test["top"], test["f"], test.get("args", ""), *MAKE_DEFAULTS])
    return test["top"] + "_" + hashlib.sha1(text.encode()).hexdigest()[:10]


class JobSlots:
    """A make jobserver on a named pipe, the calling make's when there is one.

    A run keeps one slot of its own, as make gives every recipe, and takes
    tokens from the pipe only for work beside it. A run that lent its own
    slot to the pipe could lose it to a run that then waits for a build lock
    that the first run holds, and on a machine of two slots both would stop.
    """

    OWN = b""

    def __init__(self, jobs):
        found = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        self.jobs = jobs
        self.owned = found is None
        if self.owned:
            self.path = BUILD / f"jobslots.{os.getpid()}"
            BUILD.mkdir(parents=True, exist_ok=True)
            if self.path.exists():
                self.path.unlink()
            os.mkfifo(self.path)
        else:
            self.path = pathlib.Path(found.group(1))
        self.fd = os.open(self.path, os.O_RDWR | os.O_NONBLOCK)
        if self.owned:
            os.write(self.fd, b"+" * (jobs - 1))
        self.own_free = True
        self.own_lock = threading.Lock()
        self.wake_read, self.wake_write = os.pipe()
        os.set_blocking(self.wake_read, False)

    def acquire(self):
        while True:
            with self.own_lock:
                if self.own_free:
                    self.own_free = False
                    return self.OWN
            try:
                return os.read(self.fd, 1)
            except BlockingIOError:
                pass
            select.select([self.fd, self.wake_read], [], [])
            try:
                os.read(self.wake_read, 64)
            except BlockingIOError:
                pass

    def release(self, token):
        if token == self.OWN:
            with self.own_lock:
                self.own_free = True
            os.write(self.wake_write, b"+")
        else:
            os.write(self.fd, token)

    def make_environment(self):
        return dict(os.environ, MAKEFLAGS=f"-j{self.jobs} --jobserver-auth=fifo:{self.path}")

    def close(self):
        os.close(self.fd)
        os.close(self.wake_read)
        os.close(self.wake_write)
        if self.owned:
            self.path.unlink()


TIMES = []
TIMES_LOCK = threading.Lock()


def record(key, simulation, stage, run):
    with TIMES_LOCK:
        TIMES.append((key, simulation, stage, run["wall"], run["cpu"]))


def measured(command, log, timeout=None, **options):
    """Run a command into an open log and take its wall and processor time."""
    started = time.monotonic()
    process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, **options)
    expired = threading.Event()

    # The process is signalled directly, because Popen.kill would reap it
    # before wait4 collects its resource use
    def expire():
        expired.set()
        try:
            os.kill(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    timer = threading.Timer(timeout, expire) if timeout else None
    if timer:
        timer.start()
    _, status, usage = os.wait4(process.pid, 0)
    if timer:
        timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    return {"code": process.returncode, "expired": expired.is_set(),
            "wall": time.monotonic() - started, "cpu": usage.ru_utime + usage.ru_stime}


def verilate(key, test):
    folder = BUILD / "obj" / key
    folder.mkdir(parents=True, exist_ok=True)
    command = ["verilator", *VERILATOR_FLAGS,
               "-f", str(ROOT / test["f"]), "--top-module", test["top"],
               *shlex.split(test.get("args", "")),
               "-Mdir", str(folder), "-o", "sim"]
    with open(folder / "build.log", "w") as handle:
        run = measured(command, handle, cwd=ROOT)
    record(key, "", "verilate", run)
    return run["code"] == 0, folder / "build.log"


def compiler_cache():
    """Make arguments and environment for ccache, when it is installed."""
    if shutil.which("ccache") is None:
        return [], {}
    environment = {
        "CCACHE_DIR": os.environ.get("CCACHE_DIR", str(ROOT / "build" / "ccache")),
        "CCACHE_BASEDIR": os.environ.get("CCACHE_BASEDIR", str(ROOT)),
        "CCACHE_SLOPPINESS": "pch_defines,time_macros",
        "CCACHE_NOHASHDIR": "1",
    }
    return ["OBJCACHE=ccache"], environment


def make_variables(test):
    """The default make variables, then those of the test's -MAKEFLAGS arguments, which win."""
    words = shlex.split(test.get("args", ""))
    return MAKE_DEFAULTS + [value for flag, value in zip(words, words[1:]) if flag == "-MAKEFLAGS"]


def compile_model(key, test, slots):
    folder = BUILD / "obj" / key
    arguments, cache_environment = compiler_cache()
    command = ["make", "-C", str(folder), "-f", f"V{test['top']}.mk", *arguments,
               *make_variables(test), "sim"]
    with open(folder / "build.log", "a") as handle:
        run = measured(command, handle, cwd=ROOT, env=dict(slots.make_environment(), **cache_environment))
    record(key, "", "compile", run)
    return run["code"] == 0, folder / "build.log"


def simulate(group, key, seed, extra):
    """Run one simulation and then the post check of every test in the group."""
    name = group[0]["name"]
    folder = BUILD / "run" / name
    folder.mkdir(parents=True, exist_ok=True)
    env = dict(os.environ, ZM_ROOT=str(ROOT), ZM_RUN=str(folder))
    timeout = int(group[0].get("timeout", "900"))
    log = folder / "sim.log"
    started = time.time()
    # A failed run leaves no data of an earlier one behind
    (folder / "coverage.dat").unlink(missing_ok=True)
    with open(log, "w") as handle:
        if "pre" in group[0]:
            pre = measured(group[0]["pre"], handle, timeout, shell=True, cwd=folder, env=env)
            record(key, name, "pre", pre)
            if pre["code"] != 0:
                reason = f"pre command over {timeout} s" if pre["expired"] else "pre-command failed"
                return {t["name"]: (False, reason, log, time.time() - started) for t in group}
        command = [str(BUILD / "obj" / key / "sim"), "+verilator+rand+reset+2",
                   f"+verilator+seed+{seed}", *shlex.split(group[0].get("plus", "")), *extra]
        result = measured(command, handle, timeout, cwd=folder, env=env)
        record(key, name, "simulate", result)
    text = log.read_text(errors="replace")
    if result["expired"]:
        reason = f"wall-clock limit of {timeout} s"
    elif result["code"] != 0:
        reason = f"exit code {result['code']}"
    elif "TEST FAILED" in text or "%Error" in text:
        reason = "failure reported"
    elif "TEST PASSED" not in text:
        reason = "no TEST PASSED line"
    else:
        reason = ""
    if reason:
        return {t["name"]: (False, reason, log, time.time() - started) for t in group}

    results = {}
    for test in group:
        if "post" not in test:
            results[test["name"]] = (True, "", log, time.time() - started)
            continue
        post_log = folder / f"{test['name']}.post.log"
        with open(post_log, "w") as handle:
            post = measured(test["post"], handle, timeout, shell=True, cwd=folder, env=env)
        record(key, name, "post", post)
        if post["expired"]:
            ok, reason = False, f"post check over {timeout} s"
        else:
            ok, reason = post["code"] == 0, "" if post["code"] == 0 else "post check failed"
        results[test["name"]] = (ok, reason, post_log, time.time() - started)
    return results


DURATIONS = BUILD / "durations.tsv"


def read_durations():
    """Processor seconds of each simulation in earlier runs."""
    durations = {}
    if DURATIONS.exists():
        for line in DURATIONS.read_text().splitlines()[1:]:
            name, seconds = line.split("\t")
            durations[name] = float(seconds)
    return durations


def write_durations(durations):
    for _, simulation, stage, _, cpu in TIMES:
        if stage == "simulate":
            durations[simulation] = cpu
    lines = ["simulation\tcpu"] + [f"{name}\t{durations[name]:.1f}" for name in sorted(durations)]
    DURATIONS.write_text("\n".join(lines) + "\n")


def write_times(groups):
    """Write every timed step and print the sums per build key and simulation."""
    BUILD.mkdir(parents=True, exist_ok=True)
    with open(BUILD / "times.tsv", "w") as handle:
        handle.write("key\tsimulation\tstage\twall\tcpu\n")
        for key, simulation, stage, wall, cpu in TIMES:
            handle.write(f"{key}\t{simulation}\t{stage}\t{wall:.1f}\t{cpu:.1f}\n")

    def total(rows, stage):
        chosen = [row for row in rows if row[2] == stage]
        if not chosen:
            return "-"
        return f"{sum(row[3] for row in chosen):.0f}/{sum(row[4] for row in chosen):.0f}"

    lines = ["times in seconds, wall/processor", "",
             f"{'build key':34} {'first test':34} {'sims':>4} {'verilate':>11} {'compile':>11} {'simulate':>11}"]
    for key in groups:
        rows = [row for row in TIMES if row[0] == key]
        first = next(iter(groups[key].values()))[0]["name"]
        lines.append(f"{key:34} {first:34} {len(groups[key]):4} {total(rows, 'verilate'):>11} "
                     f"{total(rows, 'compile'):>11} {total(rows, 'simulate'):>11}")
    lines += ["", f"{'simulation over 60 s of processor time':52} {'pre':>11} {'simulate':>11} {'post':>11}"]
    simulations = sorted({row[1] for row in TIMES if row[1]})
    for simulation in simulations:
        rows = [row for row in TIMES if row[1] == simulation]
        if sum(row[4] for row in rows) < 60:
            continue
        lines.append(f"{simulation:52} {total(rows, 'pre'):>11} {total(rows, 'simulate'):>11} "
                     f"{total(rows, 'post'):>11}")
    lines += ["", f"{'stage':52} {'sum':>11}"]
    for stage in ("verilate", "compile", "pre", "simulate", "post"):
        lines.append(f"{stage:52} {total(TIMES, stage):>11}")
    (BUILD / "times.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines), flush=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("-k", dest="pattern", help="regular expression on test names")
    parser.add_argument("-j", dest="jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--list", action="store_true")
    parser.add_argument("--group", choices=GROUPS, default="", help="run this group instead")
    parser.add_argument("--all", action="store_true", help="run every group")
    parser.add_argument("--build-only", action="store_true", help="build the models and run nothing")
    parser.add_argument("--plus", default="", help="plusargs added to every simulation (quoted)")
    parser.add_argument("--coverage", action="store_true", help="build with coverage in build/cov")
    options = parser.parse_args()

    # The coverage models differ in their arguments, so they get build keys of their own
    global BUILD, DURATIONS
    if options.coverage:
        BUILD = ROOT / "build" / "cov"
        DURATIONS = BUILD / "durations.tsv"
        VERILATOR_FLAGS.extend(COVERAGE_FLAGS)

    tests = parse_lists(options.pattern, "all" if options.all else options.group)
    if options.list:
        for test in tests:
            print(test["name"], "(known issue)" if "known" in test else "")
        return 0
    if not tests:
        print("test: no test matched")
        return 1

    # One model per build key, one simulation per identical stimulus
    groups = {}
    for test in tests:
        key = build_key(test)
        stimulus = (test.get("pre", ""), test.get("plus", ""), test.get("timeout", "900"))
        groups.setdefault(key, {}).setdefault(stimulus, []).append(test)

    def limit(group):
        return int(group[0].get("timeout", "900"))

    # A simulation not yet timed counts as long as its time limit
    durations = read_durations()

    def expected(group):
        return durations.get(group[0]["name"], limit(group))

    def weight(key):
        return max(limit(group) for group in groups[key].values()), len(groups[key])

    # Each task holds one job slot, and a compile takes more from the jobserver
    by_name = {test["name"]: test for test in tests}
    results = {}
    locks = {}
    slots = JobSlots(options.jobs)
    finished = queue.Queue()
    ready = []
    order = itertools.count()
    running = 0

    def schedule(priority, kind, key, group=None):
        heapq.heappush(ready, ((-priority[0], -priority[1], kind), next(order), kind, key, group))

    def work(token, kind, key, group):
        try:
            first = next(iter(groups[key].values()))[0]
            if kind == "verilate":
                # Runs started side by side share build folders, so each build is locked
                folder = BUILD / "obj" / key
                folder.mkdir(parents=True, exist_ok=True)
                locks[key] = open(folder / ".lock", "w")
                fcntl.flock(locks[key], fcntl.LOCK_EX)
                outcome = verilate(key, first)
            elif kind == "compile":
                outcome = compile_model(key, first, slots)
            else:
                outcome = simulate(group, key, options.seed, shlex.split(options.plus))
        except Exception as error:
            outcome = error
        finally:
            slots.release(token)
        finished.put((kind, key, group, outcome))

    def settle(kind, key, group, outcome):
        if isinstance(outcome, Exception):
            raise outcome
        if kind == "simulate":
            results.update(outcome)
            for name, (ok, reason, log, seconds) in outcome.items():
                test = by_name[name]
                state = "PASS" if ok else ("KNOWN" if "known" in test else "FAIL")
                where = f" ({reason}: {log.relative_to(ROOT)})" if not ok else ""
                print(f"{state:5} {name} {seconds:.1f} s{where}", flush=True)
            return
        ok, log = outcome
        if kind == "compile" or not ok:
            locks.pop(key).close()
        if not ok:
            print(f"BUILD FAILED {key}: see {log.relative_to(ROOT)}", flush=True)
            for failed_group in groups[key].values():
                for test in failed_group:
                    results[test["name"]] = (False, "build failed", log, 0.0)
        elif kind == "verilate":
            schedule(weight(key), "compile", key)
        elif not options.build_only:
            for stimulus_group in groups[key].values():
                schedule((expected(stimulus_group), 0), "simulate", key, stimulus_group)

    for key in groups:
        schedule(weight(key), "verilate", key)
    try:
        while ready or running:
            if ready:
                token = slots.acquire()
                while not finished.empty():
                    running -= 1
                    settle(*finished.get())
                if not ready:
                    slots.release(token)
                    continue
                _, _, kind, key, group = heapq.heappop(ready)
                running += 1
                threading.Thread(target=work, args=(token, kind, key, group)).start()
            else:
                running -= 1
                settle(*finished.get())
    finally:
        slots.close()

    # A build-only run leaves the times of the full runs in place
    if options.build_only:
        broken = sorted({build_key(by_name[name]) for name in results})
        print(f"build: {len(groups) - len(broken)} built, {len(broken)} failed")
        return 0 if not broken else 1

    write_times(groups)
    write_durations(durations)
    passed = sum(1 for t in tests if "known" not in t and results[t["name"]][0])
    failed = sum(1 for t in tests if "known" not in t and not results[t["name"]][0])
    for test in tests:
        if "known" in test:
            ok = results[test["name"]][0]
            print(f"known issue {test['name']}: {'now passes' if ok else 'fails'} ({test['known']})")
    for test in tests:
        if "known" not in test and not results[test["name"]][0]:
            print(f"failed: {test['name']} ({results[test['name']][1]})")
    print(f"test: {passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
