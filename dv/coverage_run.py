#!/usr/bin/env python3
"""Run the tests of dv/**/tests.yaml in Verilator builds with line and branch coverage."""

import argparse
import itertools
import json
import os
import queue
import re
import resource
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
RUN_DIR = ROOT / "build" / "coverage"

# an instrumented model runs slower than the simulator, so each time limit is doubled
TIME_SCALE = 2
WRAPPER = ROOT / "dv" / "coverage_sim.sh"

# Builds left out, with the reason printed in the run.
BUILDS_LEFT_OUT = {
    "dv/tb/tb_top_load.f": "the full-size build compiles for over ten minutes; each of its "
    "units is compiled and run in the two-lane build and in the unit testbenches",
}


def plan(tests):
    """Tests to run, tests left out with their reasons."""
    selected, left_out = [], []
    for test in tests:
        if not test.get("top"):
            left_out.append((test["name"], "no testbench top, its generator is the test"))
            continue
        reason = next((why for name, why in BUILDS_LEFT_OUT.items() if name in test["files"]), None)
        if reason:
            left_out.append((test["name"], reason))
            continue
        selected.append(test)
    return selected, left_out


def build_key(test):
    return (test["top"], tuple(test["files"]))


def list_argument(test):
    return ",".join(str(ROOT / name) for name in test["files"])


def build_model(key, jobs):
    top, files = key
    log_path = RUN_DIR / "builds" / f"{top}-{abs(hash(files)) % 10**8}.log"
    log_path.parent.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    command = [str(WRAPPER), "--build", ",".join(str(ROOT / name) for name in files), top]
    environment = dict(os.environ, RB_ROOT=str(ROOT), RB_COVERAGE_BUILD_JOBS=str(jobs))
    with log_path.open("w") as log:
        result = subprocess.run(command, cwd=ROOT, env=environment, stdout=log, stderr=subprocess.STDOUT, check=False)
    return result.returncode == 0, time.monotonic() - start, log_path


def generate(test, test_dir):
    """Run a test's generator; None when it passed, else the reason."""
    if not test.get("gen"):
        return None
    environment = dict(os.environ, RB_ROOT=str(ROOT))
    with (test_dir / "sim.log").open("a") as log:
        try:
            code = run_tests.run_bounded(
                test["gen"],
                TIME_SCALE * test["timeout_s"],
                shell=True,
                cwd=test_dir,
                env=environment,
                stdout=log,
                stderr=subprocess.STDOUT,
            )
        except subprocess.TimeoutExpired:
            return f"generator over {TIME_SCALE * test['timeout_s']} s"
    return None if code == 0 else f"generator exited {code}"


def simulate(test, test_dir, seconds):
    command = [str(WRAPPER), str(test_dir), list_argument(test), test["top"], str(test["seed"])]
    command += [str(argument) for argument in test["plusargs"]]
    environment = dict(os.environ, RB_ROOT=str(ROOT))
    log_path = test_dir / "sim.log"
    with log_path.open("a") as log:
        log.write("command: " + " ".join(command) + "\n")
        log.flush()
        try:
            code = run_tests.run_bounded(
                command, seconds, cwd=test_dir, env=environment, stdout=log, stderr=subprocess.STDOUT
            )
        except subprocess.TimeoutExpired:
            return "TIMEOUT", f"wall clock over {seconds} s"
    found = run_tests.judge_log(log_path.read_text(errors="replace"))
    if code == 2:
        return "BUILD", "the design did not build"
    if code != 0:
        return "FAIL", f"simulator exited {code}" + (f": {found}" if found else "")
    if found:
        return "FAIL", found
    return "PASS", ""


class Runner:
    """Simulations first, then the largest build and its generators, then the rest."""

    def __init__(self, tests, jobs, build_jobs):
        self.tests = tests
        self.jobs = jobs
        self.build_jobs = build_jobs
        self.queue = queue.PriorityQueue()
        self.order = itertools.count()
        self.lock = threading.Lock()
        self.built = {}
        self.generated = {}
        self.started = {}
        self.pending = set()
        self.done = threading.Event()
        self.results = {}

    def put(self, priority, action, argument):
        self.queue.put((priority, next(self.order), action, argument))

    def work(self):
        while True:
            _, _, action, argument = self.queue.get()
            if action is None:
                return
            try:
                action(argument)
            except Exception as problem:  # a crash fails its build or test, never the run
                self.crashed(action, argument, f"{type(problem).__name__}: {problem}")

    def crashed(self, action, argument, reason):
        print(f"coverage_run: {reason}", flush=True)
        if action == self.build:
            with self.lock:
                self.built[argument] = False
        elif action == self.generate:
            with self.lock:
                self.generated[argument["name"]] = reason
        else:
            with self.lock:
                self.finish(argument, "FAIL", reason)
        self.release()

    def run(self):
        sizes = {}
        for test in self.tests:
            sizes[build_key(test)] = sizes.get(build_key(test), 0) + 1
        keys = sorted(sizes, key=lambda key: -sizes[key])
        self.largest = keys[0]
        for key in keys:
            self.put(1 if key == keys[0] else 3, self.build, key)
        for test in self.tests:
            self.put(2 if build_key(test) == keys[0] else 4, self.generate, test)
        workers = [threading.Thread(target=self.work) for _ in range(self.jobs)]
        for worker in workers:
            worker.start()
        self.done.wait()
        for _ in workers:
            self.put(9, None, None)
        for worker in workers:
            worker.join()
        return self.results

    def build(self, key):
        # the largest build is on the longest path, so it compiles with more jobs
        jobs = max(self.build_jobs, self.jobs // 2) if key == self.largest else self.build_jobs
        passed, seconds, log_path = build_model(key, jobs)
        label = "built" if passed else "BUILD FAILED"
        print(f"{label} {key[0]} ({', '.join(key[1][-1:])}) {seconds:.0f}s", flush=True)
        if not passed:
            print(log_path.read_text(errors="replace")[-3000:], flush=True)
        with self.lock:
            self.built[key] = passed
        self.release()

    def generate(self, test):
        test_dir = RUN_DIR / "test" / test["name"]
        if test_dir.exists():
            shutil.rmtree(test_dir)
        test_dir.mkdir(parents=True)
        self.started[test["name"]] = time.monotonic()
        reason = generate(test, test_dir)
        with self.lock:
            self.generated[test["name"]] = reason
        self.release()

    def release(self):
        """Submit every simulation whose build and generator are done."""
        with self.lock:
            for test in self.tests:
                name = test["name"]
                key = build_key(test)
                if name in self.results or name in self.pending:
                    continue
                if name not in self.generated or key not in self.built:
                    continue
                if self.generated[name] is not None:
                    self.finish(test, "FAIL", self.generated[name])
                elif not self.built[key]:
                    self.finish(test, "BUILD", "the design did not build")
                else:
                    self.pending.add(name)
                    self.put(0, self.simulate, test)

    def simulate(self, test):
        test_dir = RUN_DIR / "test" / test["name"]
        self.started[test["name"]] = time.monotonic()
        status, reason = simulate(test, test_dir, TIME_SCALE * test["timeout_s"])
        with self.lock:
            self.finish(test, status, reason)

    def finish(self, test, status, reason):
        name = test["name"]
        seconds = time.monotonic() - self.started.get(name, time.monotonic())
        test_dir = RUN_DIR / "test" / name
        test_dir.mkdir(parents=True, exist_ok=True)
        record = {"name": name, "status": status, "reason": reason, "seconds": seconds,
                  "xfail": test.get("xfail") or None}
        (test_dir / "result.json").write_text(json.dumps(record))
        self.results[name] = record
        if test.get("xfail"):
            label = "XPASS" if status == "PASS" else "XFAIL"
        else:
            label = "PASS" if status == "PASS" else "FAIL"
        detail = f"  {status.lower()}: {reason}" if reason else ""
        print(f"{label:5} {name} {seconds:.1f}s{detail}", flush=True)
        if len(self.results) == len(self.tests):
            self.done.set()


def main():
    global RUN_DIR
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-k", dest="pattern", help="run only tests whose name matches this regex")
    parser.add_argument("-j", dest="jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--build-jobs", type=int, default=2, help="compile jobs of each build")
    parser.add_argument("--out", default=str(RUN_DIR), help="folder of the run's results")
    arguments = parser.parse_args()
    RUN_DIR = Path(arguments.out).resolve()

    tests = run_tests.load_tests()
    if arguments.pattern:
        tests = [test for test in tests if re.search(arguments.pattern, test["name"])]
    selected, left_out = plan(tests)

    if RUN_DIR.exists():
        shutil.rmtree(RUN_DIR)
    RUN_DIR.mkdir(parents=True)
    for name, reason in left_out:
        print(f"not run under coverage: {name} ({reason})")
    (RUN_DIR / "left_out.json").write_text(json.dumps(left_out))
    if not selected:
        print("coverage: no tests selected")
        return 1

    start = time.monotonic()
    results = Runner(selected, max(1, arguments.jobs), arguments.build_jobs).run()
    unexpected = [r for r in results.values() if r["status"] != "PASS" and not r["xfail"]]
    passed = sum(1 for r in results.values() if r["status"] == "PASS")
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(
        f"{passed} passed, {len(unexpected)} failed in {time.monotonic() - start:.0f}s"
        f" ({usage.ru_utime + usage.ru_stime:.0f}s of processor time)"
    )
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
