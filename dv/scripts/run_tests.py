#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# run_tests.py : build and run the Verilator test lists
# ----------------------------------------------------------------------------
"""Build and run the self-checking tests named in dv/tb/*/tests.list.

A list line is ``name key=value ...`` with the keys

  top     testbench top module
  f       file list passed to Verilator with -f
  args    extra Verilator arguments (quoted)
  plus    run-time plusargs (quoted)
  pre     command run first in the test's run folder (quoted)
  post    command run last in the run folder, a check that must exit 0 (quoted)
  timeout wall-clock limit in seconds (default 900)
  known   reason, when the test is a listed known issue
  group   "long" for a measurement run only with --long (make test-long)

A test passes when its simulation exits 0, prints TEST PASSED and prints
no TEST FAILED and no Verilator error, and its post command exits 0. A known-issue test is run and
reported on its own line and does not count towards the failures.
"""

import argparse
import concurrent.futures
import fcntl
import hashlib
import os
import pathlib
import re
import shlex
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
BUILD = ROOT / "build" / "test"

VERILATOR_FLAGS = [
    "--binary",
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
]


def parse_lists(pattern, long_group):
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
            if (test.get("group") == "long") != long_group:
                continue
            if pattern is None or re.search(pattern, test["name"]):
                tests.append(test)
    names = [t["name"] for t in tests]
    duplicated = {n for n in names if names.count(n) > 1}
    if duplicated:
        sys.exit(f"duplicated test names: {sorted(duplicated)}")
    return tests


def build_key(test):
    text = "|".join([test["top"], test["f"], test.get("args", "")])
    return test["top"] + "_" + hashlib.sha1(text.encode()).hexdigest()[:10]


def build(key, test, jobs):
    folder = BUILD / "obj" / key
    folder.mkdir(parents=True, exist_ok=True)
    command = ["verilator", *VERILATOR_FLAGS, f"-j", str(jobs),
               "-f", str(ROOT / test["f"]), "--top-module", test["top"],
               *shlex.split(test.get("args", "")),
               "-Mdir", str(folder), "-o", "sim"]
    log = folder / "build.log"
    # Runs started side by side share build folders, so each build is locked
    with open(folder / ".lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        with open(log, "w") as handle:
            result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    return result.returncode == 0, log


def run(test, key, seed):
    folder = BUILD / "run" / test["name"]
    folder.mkdir(parents=True, exist_ok=True)
    env = dict(os.environ, ZM_ROOT=str(ROOT), ZM_RUN=str(folder))
    timeout = int(test.get("timeout", "900"))
    log = folder / "sim.log"
    started = time.time()
    with open(log, "w") as handle:
        try:
            if "pre" in test:
                pre = subprocess.run(test["pre"], shell=True, cwd=folder, env=env,
                                     stdout=handle, stderr=subprocess.STDOUT, timeout=timeout)
                if pre.returncode != 0:
                    return False, "pre-command failed", log, time.time() - started
            command = [str(BUILD / "obj" / key / "sim"), "+verilator+rand+reset+2",
                       f"+verilator+seed+{seed}", *shlex.split(test.get("plus", ""))]
            result = subprocess.run(command, cwd=folder, env=env, stdout=handle,
                                    stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            return False, f"wall-clock limit of {timeout} s", log, time.time() - started
    text = log.read_text(errors="replace")
    if result.returncode != 0:
        return False, f"exit code {result.returncode}", log, time.time() - started
    if "TEST FAILED" in text or "%Error" in text:
        return False, "failure reported", log, time.time() - started
    if "TEST PASSED" not in text:
        return False, "no TEST PASSED line", log, time.time() - started
    if "post" in test:
        with open(log, "a") as handle:
            try:
                post = subprocess.run(test["post"], shell=True, cwd=folder, env=env,
                                      stdout=handle, stderr=subprocess.STDOUT, timeout=timeout)
            except subprocess.TimeoutExpired:
                return False, f"post check over {timeout} s", log, time.time() - started
        if post.returncode != 0:
            return False, "post check failed", log, time.time() - started
    return True, "", log, time.time() - started


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("-k", dest="pattern", help="regular expression on test names")
    parser.add_argument("-j", dest="jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--list", action="store_true")
    parser.add_argument("--long", action="store_true", help="run the long measurements instead")
    options = parser.parse_args()

    tests = parse_lists(options.pattern, options.long)
    if options.list:
        for test in tests:
            print(test["name"], "(known issue)" if "known" in test else "")
        return 0
    if not tests:
        print("test: no test matched")
        return 1

    keys = {}
    for test in tests:
        keys.setdefault(build_key(test), test)
    build_ok = {}
    per_build = max(1, options.jobs // max(1, min(len(keys), options.jobs)))
    with concurrent.futures.ThreadPoolExecutor(options.jobs) as pool:
        futures = {pool.submit(build, key, test, per_build): key for key, test in keys.items()}
        for future in concurrent.futures.as_completed(futures):
            ok, log = future.result()
            build_ok[futures[future]] = ok
            if not ok:
                print(f"BUILD FAILED {futures[future]}: see {log.relative_to(ROOT)}", flush=True)

    results = {}
    with concurrent.futures.ThreadPoolExecutor(options.jobs) as pool:
        futures = {}
        for test in tests:
            key = build_key(test)
            if build_ok[key]:
                futures[pool.submit(run, test, key, options.seed)] = test
            else:
                results[test["name"]] = (False, "build failed", None, 0.0)
        for future in concurrent.futures.as_completed(futures):
            test = futures[future]
            results[test["name"]] = future.result()
            ok, reason, log, seconds = results[test["name"]]
            state = "PASS" if ok else ("KNOWN" if "known" in test else "FAIL")
            where = f" ({reason}: {log.relative_to(ROOT)})" if not ok and log else ""
            print(f"{state:5} {test['name']} {seconds:.1f} s{where}", flush=True)

    passed = sum(1 for t in tests if "known" not in t and results[t["name"]][0])
    failed = sum(1 for t in tests if "known" not in t and not results[t["name"]][0])
    known = [t for t in tests if "known" in t]
    for test in known:
        ok = results[test["name"]][0]
        print(f"known issue {test['name']}: {'now passes' if ok else 'fails'} ({test['known']})")
    for test in tests:
        if "known" not in test and not results[test["name"]][0]:
            print(f"failed: {test['name']} ({results[test['name']][1]})")
    print(f"test: {passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
