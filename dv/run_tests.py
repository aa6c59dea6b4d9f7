#!/usr/bin/env python3
import json
import os
import re
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
RESULT = re.compile(r"^(\S+): (\d+) passed, (\d+) failed\s*$", re.M)
TIMEOUT = 1800
BUILD_TIMEOUT = 3600

running = set()
running_lock = threading.Lock()
stopping = threading.Event()


def read_list(path):
    entries = []
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            entries.append([field.strip() for field in line.split("|", 2)])
    return entries


def read_times(path):
    times = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                fields = line.split()
                if len(fields) == 2:
                    times[fields[0]] = float(fields[1])
    return times


# the testbench and vector files that a test command reads from the build, with their times
def input_times(command, build):
    paths = [build + path for path in re.findall(r"\$BUILD(/[^\s=]+)", command)]
    return {path: os.stat(path).st_mtime_ns if os.path.exists(path) else None for path in paths}


def job_count(variable="VDF_TEST_JOBS"):
    value = os.environ.get(variable, "")
    if value:
        if not value.isdigit() or int(value) < 1:
            sys.exit(f"{variable} must be a positive integer, not {value!r}")
        return int(value)
    return len(os.sched_getaffinity(0)) or os.cpu_count() or 1


# every command runs in its own session, so a time-out or an interrupt can kill the whole group
def run(command, log, env, timeout=TIMEOUT):
    start = time.time()
    with open(log, "w") as handle:
        process = subprocess.Popen(command, shell=True, cwd=ROOT, env=env, stdin=subprocess.DEVNULL,
                                   stdout=handle, stderr=subprocess.STDOUT, start_new_session=True)
        with running_lock:
            running.add(process)
            if stopping.is_set():
                os.killpg(process.pid, signal.SIGKILL)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            handle.write("\ntime-out\n")
            code = -1
        with running_lock:
            running.discard(process)
    with open(log) as handle:
        return handle.read(), code, time.time() - start


def stop_all():
    with running_lock:
        stopping.set()
        for process in running:
            try:
                os.killpg(process.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass


def main():
    build = os.environ.get("BUILD", os.path.join(ROOT, "build"))
    log_dir = os.path.join(build, "logs")
    os.makedirs(log_dir, exist_ok=True)
    env = dict(os.environ, BUILD=build)
    tests = read_list(os.path.join(ROOT, "dv", "tests.txt"))
    known = {entry[0]: entry[1] for entry in read_list(os.path.join(ROOT, "dv", "known_failures.txt"))}

    # selection
    only = sys.argv[1:]
    unknown = [name for name in only if name not in {test[0] for test in tests}]
    if unknown:
        print(f"test: no such test {' '.join(unknown)}")
        return 1
    tests = [test for test in tests if not only or test[0] in only]
    command_of = {name: command for name, _, command in tests}

    # builds, side by side in one make, so that their compiles share its job slots; the largest starts first
    targets = sorted(dict.fromkeys(test[1] for test in tests), key=lambda target: target != "top-tb")
    log = os.path.join(log_dir, "build.log")
    output, code, _ = run(f"make -s -j{job_count('NPROC')} {' '.join(targets)}", log, env, BUILD_TIMEOUT)
    if code != 0:
        print(output.rstrip()[-3000:])
        print(f"test: build of {' '.join(targets)} failed, see {os.path.relpath(log, ROOT)} "
              f"and the testbench logs in {os.path.relpath(build, ROOT)}")
        return 1

    # simulations, longest recorded first
    times_path = os.path.join(log_dir, "times.txt")
    times = read_times(times_path)
    results_path = os.path.join(log_dir, "results.json")
    results = {}
    if os.path.exists(results_path):
        with open(results_path) as handle:
            results = json.load(handle)
    inputs = {}
    for name, _, command in tests:
        inputs[name] = input_times(command, build)
        results.pop(name, None)
        if os.path.exists(os.path.join(log_dir, name + ".dat")):
            os.remove(os.path.join(log_dir, name + ".dat"))
    # without recorded times, the top-level tests go first, because they hold the longest runs
    order = sorted(tests, key=lambda test: (-times.get(test[0], float("inf")), test[1] != "top-tb"))
    pool = ThreadPoolExecutor(max_workers=job_count())
    futures = {name: pool.submit(run, f"{command} +verilator+coverage+file+{os.path.join(log_dir, name + '.dat')}",
                                 os.path.join(log_dir, name + ".log"), env)
               for name, _, command in order}

    passed, failed, known_failed, fixed = [], [], [], []
    try:
        for name, _, _ in tests:
            output, code, seconds = futures[name].result()
            times[name] = seconds
            log = os.path.join(log_dir, name + ".log")
            counts = RESULT.findall(output)
            checks = sum(int(p) for _, p, _ in counts)
            errors = sum(int(f) for _, _, f in counts)
            ok = code == 0 and bool(counts) and errors == 0 and checks > 0
            data = os.path.join(log_dir, name + ".dat")
            results[name] = {"command": command_of[name], "inputs": inputs[name], "passed": ok, "checks": checks,
                             "errors": errors, "code": code,
                             "data_mtime": os.stat(data).st_mtime_ns if os.path.exists(data) else None}
            verdict = "pass" if ok else "FAIL"
            if not ok and name in known:
                verdict = "known"
                known_failed.append(name)
            elif ok and name in known:
                fixed.append(name)
                passed.append(name)
            elif ok:
                passed.append(name)
            else:
                failed.append(name)
            print(f"{name:28s} {verdict:6s} {checks:8d} checks {errors:6d} errors "
                  f"{seconds:7.1f} s  {os.path.relpath(log, ROOT)}", flush=True)
            for line in output.splitlines():
                if line.startswith("measure:") or re.match(r"^\w+: [\d.]+ operations per cycle", line):
                    print(f"    {name}: {line}")
    except KeyboardInterrupt:
        pool.shutdown(wait=False, cancel_futures=True)
        raise
    pool.shutdown()

    with open(times_path, "w") as handle:
        for name, seconds in sorted(times.items()):
            handle.write(f"{name} {seconds:.1f}\n")
    # make coverage takes the data of these runs while the testbench and the command are unchanged
    with open(results_path, "w") as handle:
        json.dump(results, handle, indent=1, sort_keys=True)
    for name in known_failed:
        print(f"known issue: {name} fails ({known[name]})")
    for name in fixed:
        print(f"known issue: {name} now passes, remove it from dv/known_failures.txt")
    print(f"test: {len(passed)} passed, {len(failed)} failed")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except KeyboardInterrupt:
        stop_all()
        sys.exit("test: interrupted")
