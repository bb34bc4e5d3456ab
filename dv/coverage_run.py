#!/usr/bin/env python3
"""Run the tests counted in dv/coverage_tests.yaml in Verilator builds with line and branch coverage."""

import argparse
import itertools
import json
import os
import queue
import re
import resource
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

import yaml

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
RUN_DIR = ROOT / "build" / "coverage"

# an instrumented model runs slower than the simulator, so each time limit is doubled
TIME_SCALE = 2
WRAPPER = ROOT / "dv" / "coverage_sim.sh"
PLAN = ROOT / "dv" / "coverage_tests.yaml"
BUILD_LIMIT_S = 3600

# Builds left out, with the reason printed in the run.
BUILDS_LEFT_OUT = {
    "dv/tb/tb_top_load.f": "the full-size build compiles for over ten minutes; each of its "
    "units is compiled and run in the one-lane build and in the unit testbenches",
}


def run_bounded(command, seconds, **options):
    """Exit code and processor seconds of a command, whose process group is killed on a time-out."""
    process = subprocess.Popen(command, start_new_session=True, **options)
    expired = threading.Event()

    def kill():
        expired.set()
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    timer = threading.Timer(seconds, kill)
    timer.start()
    try:
        _, status, usage = os.wait4(process.pid, 0)
    finally:
        timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    if expired.is_set():
        raise subprocess.TimeoutExpired(command, seconds)
    return process.returncode, usage.ru_utime + usage.ru_stime


def read_plan():
    """The counted tests and the tests left out with their reasons, from the committed list."""
    listed = yaml.safe_load(PLAN.read_text()) or {}
    counted = listed.get("counted") or []
    left_out = listed.get("left_out") or {}
    if not isinstance(counted, list) or not isinstance(left_out, dict):
        sys.exit(f"coverage_run: {PLAN.relative_to(ROOT)} needs a list 'counted' and a map 'left_out'")
    return counted, left_out


def plan(tests, everything):
    """Tests to run, tests left out with their reasons."""
    counted, listed_out = read_plan()
    names = {test["name"] for test in tests}
    unknown = sorted(name for name in counted + list(listed_out) if name not in names)
    if unknown:
        sys.exit(f"coverage_run: {PLAN.relative_to(ROOT)} names tests that do not exist: {', '.join(unknown)}")
    both = sorted(set(counted) & set(listed_out))
    if both:
        sys.exit(f"coverage_run: {PLAN.relative_to(ROOT)} both counts and leaves out {', '.join(both)}")
    selected, left_out = [], []
    for test in tests:
        name = test["name"]
        if not test.get("top"):
            left_out.append((name, "no testbench top, its generator is the test"))
            continue
        reason = next((why for path, why in BUILDS_LEFT_OUT.items() if path in test["files"]), None)
        if reason:
            left_out.append((name, reason))
        elif everything or name in counted:
            selected.append(test)
        elif name in listed_out:
            left_out.append((name, listed_out[name]))
        else:
            left_out.append((name, f"not yet ranked, so not in {PLAN.relative_to(ROOT)}"))
    return selected, left_out


def build_key(test):
    return (test["top"], tuple(test["files"]))


def model_name(key):
    return f"{key[0]} ({key[1][-1]})"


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
        try:
            code, cpu = run_bounded(command, BUILD_LIMIT_S, cwd=ROOT, env=environment, stdout=log,
                                    stderr=subprocess.STDOUT)
        except subprocess.TimeoutExpired:
            log.write(f"coverage_run: build over {BUILD_LIMIT_S} s\n")
            code, cpu = 1, BUILD_LIMIT_S
    return code == 0, time.monotonic() - start, cpu, log_path


def generate(test, test_dir):
    """Run a test's generator: None when it passed, else the reason, and its processor seconds."""
    if not test.get("gen"):
        return None, 0.0
    environment = dict(os.environ, RB_ROOT=str(ROOT))
    with (test_dir / "sim.log").open("a") as log:
        try:
            code, cpu = run_bounded(
                test["gen"],
                TIME_SCALE * test["timeout_s"],
                shell=True,
                cwd=test_dir,
                env=environment,
                stdout=log,
                stderr=subprocess.STDOUT,
            )
        except subprocess.TimeoutExpired:
            return f"generator over {TIME_SCALE * test['timeout_s']} s", 0.0
    return (None if code == 0 else f"generator exited {code}"), cpu


def simulate(test, test_dir, seconds):
    command = [str(WRAPPER), str(test_dir), list_argument(test), test["top"], str(test["seed"])]
    command += [str(argument) for argument in test["plusargs"]]
    environment = dict(os.environ, RB_ROOT=str(ROOT))
    log_path = test_dir / "sim.log"
    with log_path.open("a") as log:
        log.write("command: " + " ".join(command) + "\n")
        log.flush()
        try:
            code, cpu = run_bounded(
                command, seconds, cwd=test_dir, env=environment, stdout=log, stderr=subprocess.STDOUT
            )
        except subprocess.TimeoutExpired:
            return "TIMEOUT", f"wall clock over {seconds} s", seconds
    found = run_tests.judge_log(log_path.read_text(errors="replace"))
    if code == 2:
        return "BUILD", "the design did not build", cpu
    if code != 0:
        return "FAIL", f"simulator exited {code}" + (f": {found}" if found else ""), cpu
    if found:
        return "FAIL", found, cpu
    return "PASS", "", cpu


class Runner:
    """Simulations first, the longest time limit first, then the build on the longest path and its
    generators, then the rest."""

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
        self.cpu = {}
        self.build_cpu = {}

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
        # the build whose tests have the longest time limits in sum starts the longest path
        weights = {}
        for test in self.tests:
            weights[build_key(test)] = weights.get(build_key(test), 0) + test["timeout_s"]
        keys = sorted(weights, key=lambda key: -weights[key])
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
        # the first build is on the longest path, so it compiles with more jobs
        jobs = max(self.build_jobs, self.jobs // 2) if key == self.largest else self.build_jobs
        passed, seconds, cpu, log_path = build_model(key, jobs)
        label = "built" if passed else "BUILD FAILED"
        print(f"{label} {key[0]} ({', '.join(key[1][-1:])}) {seconds:.0f}s, {cpu:.0f}s of processor time", flush=True)
        if not passed:
            print(log_path.read_text(errors="replace")[-3000:], flush=True)
        with self.lock:
            self.built[key] = passed
            self.build_cpu[model_name(key)] = cpu
        self.release()

    def generate(self, test):
        test_dir = RUN_DIR / "test" / test["name"]
        if test_dir.exists():
            shutil.rmtree(test_dir)
        test_dir.mkdir(parents=True)
        self.started[test["name"]] = time.monotonic()
        reason, cpu = generate(test, test_dir)
        with self.lock:
            self.generated[test["name"]] = reason
            self.cpu[test["name"]] = cpu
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
                    self.put(-test["timeout_s"], self.simulate, test)

    def simulate(self, test):
        test_dir = RUN_DIR / "test" / test["name"]
        self.started[test["name"]] = time.monotonic()
        status, reason, cpu = simulate(test, test_dir, TIME_SCALE * test["timeout_s"])
        with self.lock:
            self.cpu[test["name"]] = self.cpu.get(test["name"], 0.0) + cpu
            self.finish(test, status, reason)

    def finish(self, test, status, reason):
        name = test["name"]
        seconds = time.monotonic() - self.started.get(name, time.monotonic())
        test_dir = RUN_DIR / "test" / name
        test_dir.mkdir(parents=True, exist_ok=True)
        record = {"name": name, "status": status, "reason": reason, "seconds": seconds,
                  "cpu": self.cpu.get(name, 0.0), "model": model_name(build_key(test)),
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
    parser.add_argument("--all", action="store_true", help="run every test with a testbench top, as for ranking")
    arguments = parser.parse_args()
    RUN_DIR = Path(arguments.out).resolve()

    selected, left_out = plan(run_tests.load_tests(), arguments.all)
    if arguments.pattern:
        selected = [test for test in selected if re.search(arguments.pattern, test["name"])]
        left_out = [(name, reason) for name, reason in left_out if re.search(arguments.pattern, name)]

    if RUN_DIR.exists():
        shutil.rmtree(RUN_DIR)
    RUN_DIR.mkdir(parents=True)
    for name, reason in left_out:
        print(f"left out of coverage: {name} ({reason})")
    (RUN_DIR / "left_out.json").write_text(json.dumps(left_out))
    if not selected:
        print("coverage: no tests selected")
        return 1

    start = time.monotonic()
    runner = Runner(selected, max(1, arguments.jobs), arguments.build_jobs)
    results = runner.run()
    (RUN_DIR / "builds.json").write_text(json.dumps(runner.build_cpu))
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
