#!/usr/bin/env python3
import argparse
import glob
import json
import os
import re
import shlex
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
HERE = os.path.join("dv", "coverage")
COVER_FILE = os.path.join(HERE, "vdf_cover.sv")
EXCLUSIONS = os.path.join(HERE, "exclusions.txt")
RESULT = re.compile(r"^(\S+): (\d+) passed, (\d+) failed\s*$", re.M)
COVER_NAME = re.compile(r"^\s*(c_\w+)\s*:\s*cover\s+property", re.M)
TARGET = 90.0
TEST_TIMEOUT = 3600

# A statement line is a source line listed by a Verilator line or branch point, and it is hit when
# such a point ran in any instance. A branch arm is either side of an if or ?: (the implicit else
# included), an arm of an if/else-if chain or a case item; Verilator files the last two under line
# coverage, so only its "block" points are left as statement blocks. Verilator places no points in
# packages or in continuous assignments without ?:, so these are not measured.
BRANCH_KINDS = {
    "branch": {"if", "else", "cond_then", "cond_else"},
    "line": {"if", "elsif", "else", "case"},
}
BLOCK_KINDS = {"line": {"block"}}
ARM_KINDS = BRANCH_KINDS["branch"] | BRANCH_KINDS["line"]


class CoverageError(Exception):
    pass


def read_list(path):
    entries = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if text and not text.startswith("#"):
                entries.append((number, [field.strip() for field in text.split("|", 2)]))
    return entries


def read_tests():
    tests = []
    for number, fields in read_list(os.path.join(ROOT, "dv", "tests.txt")):
        if len(fields) != 3 or not all(fields):
            raise CoverageError(f"dv/tests.txt:{number}: expected name | target | command")
        tests.append(tuple(fields))
    return tests


def read_known():
    return {fields[0]: fields[1] if len(fields) > 1 else ""
            for _, fields in read_list(os.path.join(ROOT, "dv", "known_failures.txt"))}


def read_rtl():
    with open(os.path.join(ROOT, "rtl", "vdf_top.f")) as handle:
        return [line.strip() for line in handle if line.strip() and not line.startswith("#")]


# a column names one arm where a line holds several of the same kind, as in a chain of ?:
def parse_span(text):
    match = re.fullmatch(r"(\d+)(?::(\d+)|-(\d+))?(?:\s+(\w+))?", text)
    if not match:
        return None
    first = int(match.group(1))
    last = int(match.group(3) or first)
    column = int(match.group(2)) if match.group(2) else None
    return first, last, match.group(4), column


def read_exclusions(rtl):
    exclusions, errors = [], []
    path = os.path.join(ROOT, EXCLUSIONS)
    if not os.path.exists(path):
        raise CoverageError(f"{EXCLUSIONS} is missing")
    for number, fields in read_list(path):
        where = f"{EXCLUSIONS}:{number}"
        if len(fields) < 3 or not fields[2]:
            errors.append(f"{where}: exclusion without a reason")
            continue
        name, span, reason = fields
        if name not in rtl:
            errors.append(f"{where}: {name} is not a file of rtl/vdf_top.f")
            continue
        parsed = parse_span(span)
        if not parsed or parsed[1] < parsed[0]:
            errors.append(f"{where}: cannot read the line span '{span}'")
            continue
        if parsed[2] and parsed[2] not in ARM_KINDS:
            errors.append(f"{where}: unknown arm kind '{parsed[2]}'")
            continue
        if parsed[3] is not None and not parsed[2]:
            errors.append(f"{where}: a column needs an arm kind")
            continue
        exclusions.append({"where": where, "file": name, "first": parsed[0], "last": parsed[1],
                           "kind": parsed[2], "column": parsed[3], "reason": reason, "lines": 0,
                           "arms": 0})
    return exclusions, errors


def make_env(testbenches):
    env = {key: value for key, value in os.environ.items()
           if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}
    env["BUILD"] = testbenches
    return env


def cpu_count():
    return len(os.sched_getaffinity(0)) or os.cpu_count() or 1


# the testbenches of make test are built with coverage, so make only builds what is out of date
def build_targets(build, testbenches, targets):
    command = ["make", "-s", f"-j{os.environ.get('NPROC') or cpu_count()}"] + targets
    start = time.time()
    run = subprocess.run(command, cwd=ROOT, env=make_env(testbenches), stdout=subprocess.PIPE,
                         stderr=subprocess.STDOUT, text=True)
    with open(os.path.join(build, "logs", "build.log"), "w") as handle:
        handle.write(" ".join(shlex.quote(part) for part in command) + "\n" + run.stdout)
    return run.returncode, time.time() - start


def instrumented(testbenches, target):
    folder = os.path.join(testbenches, target[:-len("-tb")])
    makefiles = glob.glob(os.path.join(folder, "*_classes.mk"))
    if not makefiles:
        return False
    with open(makefiles[0]) as handle:
        return re.search(r"^VM_COVERAGE\s*=\s*1\s*$", handle.read(), re.M) is not None


def run_test(build, testbenches, test):
    name, _, command = test
    data = os.path.join(build, "data", name + ".dat")
    log = os.path.join(build, "logs", name + ".log")
    if os.path.exists(data):
        os.remove(data)
    command = f"{command} +verilator+coverage+file+{data}"
    start = time.time()
    try:
        run = subprocess.run(command, shell=True, cwd=ROOT, env=make_env(testbenches), timeout=TEST_TIMEOUT,
                             stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        output, code = run.stdout, run.returncode
    except subprocess.TimeoutExpired as error:
        output = error.stdout.decode() if isinstance(error.stdout, bytes) else (error.stdout or "")
        output, code = output + "\ntime-out\n", -1
    with open(log, "w") as handle:
        handle.write(command + "\n" + output)
    counts = RESULT.findall(output)
    checks = sum(int(passed) for _, passed, _ in counts)
    errors = sum(int(failed) for _, _, failed in counts)
    passed = code == 0 and bool(counts) and errors == 0 and checks > 0
    has_data = os.path.exists(data) and os.path.getsize(data) > 0
    return {"name": name, "passed": passed, "checks": checks, "errors": errors, "code": code,
            "data": has_data, "seconds": time.time() - start, "earlier": False}


# A test that make test has run on the same testbench binary with the same command leaves its data
# and verdict in the log folder of the testbenches, and that run is taken instead of a second one.
def earlier_run(build, testbenches, test):
    name, _, command = test
    path = os.path.join(testbenches, "logs", "results.json")
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        record = json.load(handle).get(name)
    source = os.path.join(testbenches, "logs", name + ".dat")
    inputs = [testbenches + path for path in re.findall(r"\$BUILD(/[^\s=]+)", command)]
    if not record or record["command"] != command or not inputs or sorted(record["inputs"]) != sorted(inputs):
        return None
    if any(not os.path.exists(path) or os.stat(path).st_mtime_ns != record["inputs"][path] for path in inputs):
        return None
    data = os.path.join(build, "data", name + ".dat")
    if os.path.exists(data):
        os.remove(data)
    if record["data_mtime"] is not None:
        if not os.path.exists(source) or os.stat(source).st_mtime_ns != record["data_mtime"]:
            return None
        shutil.copyfile(source, data)
    shutil.copyfile(os.path.join(testbenches, "logs", name + ".log"), os.path.join(build, "logs", name + ".log"))
    return {"name": name, "passed": record["passed"], "checks": record["checks"], "errors": record["errors"],
            "code": record["code"], "data": record["data_mtime"] is not None and os.path.getsize(data) > 0,
            "seconds": 0.0, "earlier": True}


def parse_data(path):
    points = []
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", line)
            if not match:
                raise CoverageError(f"{path}:{number}: cannot read the coverage record")
            fields = {}
            for item in match.group(1).split("\x01"):
                if item:
                    key, _, value = item.partition("\x02")
                    fields[key] = value
            points.append((fields, int(match.group(2))))
    return points


def expand_lines(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def collect(points, rtl):
    # line -> hit, per file; arm key -> count, per file
    lines = {name: {} for name in rtl}
    arms = {name: {} for name in rtl}
    covers = {}
    for fields, count in points:
        name = fields.get("f", "")
        kind = fields.get("t", "")
        comment = fields.get("o", "")
        if kind == "user" or fields.get("page", "").startswith("v_user"):
            label = fields.get("h", "").split(".")[-1] if not comment else comment
            covers[(name, fields.get("l"), label)] = covers.get((name, fields.get("l"), label), 0) + count
            continue
        if name not in lines:
            continue
        if comment in BRANCH_KINDS.get(kind, ()):
            key = (int(fields["l"]), int(fields.get("n", 0)), kind, comment)
            arms[name][key] = arms[name].get(key, 0) + count
        elif comment not in BLOCK_KINDS.get(kind, ()):
            raise CoverageError(f"unknown coverage point {kind}/{comment} at {name}:{fields.get('l')}")
        for line in expand_lines(fields.get("S", "")):
            lines[name][line] = lines[name].get(line, False) or count > 0
    return lines, arms, covers


def apply_exclusions(lines, arms, exclusions):
    for exclusion in exclusions:
        name, first, last, kind = (exclusion["file"], exclusion["first"], exclusion["last"],
                                   exclusion["kind"])
        if kind is None:
            for line in [line for line in lines[name] if first <= line <= last]:
                del lines[name][line]
                exclusion["lines"] += 1
        column = exclusion["column"]
        for key in [key for key in arms[name]
                    if first <= key[0] <= last and (kind is None or key[3] == kind)
                    and (column is None or key[1] == column)]:
            del arms[name][key]
            exclusion["arms"] += 1


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def uncovered_runs(name, lines):
    runs, current = [], None
    for line in sorted(lines):
        if lines[line]:
            if current:
                runs.append(current)
            current = None
        elif current:
            current[2] = line
            current[3] += 1
        else:
            current = [name, line, line, 1]
    if current:
        runs.append(current)
    return runs


def source_line(name, line):
    try:
        with open(os.path.join(ROOT, name)) as handle:
            for number, text in enumerate(handle, 1):
                if number == line:
                    return text.strip()
    except OSError:
        pass
    return ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(os.environ.get("BUILD", os.path.join(ROOT, "build")),
                                                        "coverage"))
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("VDF_TEST_JOBS") or cpu_count()))
    parser.add_argument("--no-build", action="store_true", help="reuse the instrumented testbenches")
    parser.add_argument("--no-run", action="store_true", help="report on the data of the last run")
    args = parser.parse_args()

    build = os.path.abspath(args.build)
    testbenches = os.path.abspath(os.environ.get("BUILD", os.path.join(ROOT, "build")))
    for folder in ("logs", "data", "annotated"):
        os.makedirs(os.path.join(build, folder), exist_ok=True)
    start = time.time()
    failures = []
    report = []

    def say(text=""):
        print(text, flush=True)
        report.append(text)

    rtl = read_rtl()
    tests = read_tests()
    known = read_known()
    exclusions, errors = read_exclusions(rtl)
    failures += errors
    with open(os.path.join(ROOT, COVER_FILE)) as handle:
        expected_covers = COVER_NAME.findall(handle.read())
    if not expected_covers:
        failures.append(f"no cover property found in {COVER_FILE}")

    # instrumented builds
    targets = sorted(dict.fromkeys(target for _, target, _ in tests), key=lambda target: target != "top-tb")
    if not args.no_build and not args.no_run:
        code, seconds = build_targets(build, testbenches, targets)
        say(f"build {' '.join(targets)} {'ok' if code == 0 else 'FAILED'} {seconds:7.1f} s")
        if code:
            failures.append(f"build failed, see {build}/logs/build.log and the testbench logs in {testbenches}")
    for target in targets:
        if not instrumented(testbenches, target):
            failures.append(f"{target} in {testbenches} is not built with coverage")
    if failures:
        for failure in failures:
            say(f"coverage: {failure}")
        return 1

    # tests, the longest first when an earlier run gave their times
    timing_path = os.path.join(build, "timing.json")
    timing = {}
    if os.path.exists(timing_path):
        with open(timing_path) as handle:
            timing = json.load(handle)
    results = []
    if not args.no_run:
        order = sorted(tests, key=lambda test: -timing.get(test[0], 0.0))
        earlier = {test[0]: earlier_run(build, testbenches, test) for test in order}
        with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            for result in pool.map(lambda test: earlier[test[0]] or run_test(build, testbenches, test), order):
                results.append(result)
                verdict = "pass" if result["passed"] else ("known" if result["name"] in known else "FAIL")
                print(f"{result['name']:28s} {verdict:6s} {result['checks']:8d} checks "
                      f"{result['errors']:6d} errors "
                      + ("  run of make test" if result["earlier"] else f"{result['seconds']:7.1f} s"), flush=True)
        timing.update({result["name"]: result["seconds"] for result in results if not result["earlier"]})
        with open(timing_path, "w") as handle:
            json.dump(timing, handle, indent=1, sort_keys=True)
        for result in results:
            name = result["name"]
            if not result["passed"] and name not in known:
                failures.append(f"test {name} failed (exit {result['code']}, {result['errors']} errors), "
                                f"see {build}/logs/{name}.log")
            elif not result["data"] and name not in known:
                failures.append(f"test {name} wrote no coverage data")
            elif not result["data"]:
                say(f"known failure {name} wrote no coverage data, so it is left out")
            elif name in known and not result["passed"]:
                say(f"known failure {name} is included in the data")
    data_files = [os.path.join(build, "data", name + ".dat") for name, _, _ in tests]
    data_files = [path for path in data_files if os.path.exists(path) and os.path.getsize(path) > 0]
    missing = [name for name, _, _ in tests
               if not os.path.exists(os.path.join(build, "data", name + ".dat")) and name not in known]
    for name in missing:
        failures.append(f"no coverage data for {name}")
    if not data_files:
        failures.append("no coverage data at all")
        for failure in failures:
            say(f"coverage: {failure}")
        return 1

    # merge and annotate
    merged = os.path.join(build, "merged.dat")
    run = subprocess.run(["verilator_coverage", "--write", merged] + data_files, cwd=ROOT,
                         stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if run.returncode or not os.path.exists(merged):
        say(run.stdout)
        say("coverage: verilator_coverage could not merge the data")
        return 1
    annotated = os.path.join(build, "annotated")
    shutil.rmtree(annotated, ignore_errors=True)
    run = subprocess.run(["verilator_coverage", "--annotate", annotated, "--annotate-all", "--annotate-min", "1",
                          "--annotate-points", merged], cwd=ROOT, stdout=subprocess.PIPE,
                         stderr=subprocess.STDOUT, text=True)
    if run.returncode:
        say(run.stdout)
        failures.append("verilator_coverage could not annotate the sources")

    lines, arms, covers = collect(parse_data(merged), rtl)
    apply_exclusions(lines, arms, exclusions)
    for exclusion in exclusions:
        if exclusion["lines"] == 0 and exclusion["arms"] == 0:
            failures.append(f"{exclusion['where']}: exclusion matches no coverage point")

    # per-file table
    say()
    say(f"{'file':32s} {'lines':>15s} {'':>7s} {'branches':>15s} {'':>7s}")
    total_lines = total_line_hits = total_arms = total_arm_hits = 0
    rows = []
    for name in rtl:
        line_total, line_hits = len(lines[name]), sum(lines[name].values())
        arm_total, arm_hits = len(arms[name]), sum(1 for count in arms[name].values() if count)
        total_lines += line_total
        total_line_hits += line_hits
        total_arms += arm_total
        total_arm_hits += arm_hits
        if line_total == 0 and arm_total == 0:
            say(f"{name:32s} {'no points':>15s}")
            continue
        rows.append((name, percent(line_hits, line_total), percent(arm_hits, arm_total)))
        say(f"{name:32s} {line_hits:7d}/{line_total:<7d} {percent(line_hits, line_total):6.1f}% "
            f"{arm_hits:7d}/{arm_total:<7d} {percent(arm_hits, arm_total):6.1f}%")
    line_percent = percent(total_line_hits, total_lines)
    arm_percent = percent(total_arm_hits, total_arms)
    say(f"{'total':32s} {total_line_hits:7d}/{total_lines:<7d} {line_percent:6.1f}% "
        f"{total_arm_hits:7d}/{total_arms:<7d} {arm_percent:6.1f}%")
    excluded_lines = sum(exclusion["lines"] for exclusion in exclusions)
    excluded_arms = sum(exclusion["arms"] for exclusion in exclusions)
    say(f"excluded: {excluded_lines} lines and {excluded_arms} branch arms by {len(exclusions)} entries "
        f"of {EXCLUSIONS}")
    if total_lines == 0 or total_arms == 0:
        failures.append("the merged data holds no RTL line or branch point")
    if line_percent < TARGET:
        failures.append(f"line coverage {line_percent:.1f}% is below {TARGET:.0f}%")
    if arm_percent < TARGET:
        failures.append(f"branch coverage {arm_percent:.1f}% is below {TARGET:.0f}%")
    lowest = sorted(rows, key=lambda row: min(row[1], row[2]))[:5]
    say("lowest: " + ", ".join(f"{name} ({line:.1f}% lines, {arm:.1f}% branches)"
                               for name, line, arm in lowest))

    # cover points of the test plan
    say()
    counts = {}
    for (name, _, label), count in covers.items():
        if name == COVER_FILE:
            counts[label] = counts.get(label, 0) + count
    hit_covers = 0
    for label in expected_covers:
        if label not in counts:
            say(f"{label:28s} {'-':>10s}  NOT IN DATA")
            failures.append(f"cover point {label} is not in the coverage data")
        elif counts[label] == 0:
            say(f"{label:28s} {0:10d}  MISSED")
            failures.append(f"cover point {label} was never hit")
        else:
            hit_covers += 1
            say(f"{label:28s} {counts[label]:10d}  hit")
    say(f"cover points: {hit_covers} of {len(expected_covers)} hit")

    # uncovered regions for test planning
    runs = []
    for name in rtl:
        runs += uncovered_runs(name, lines[name])
    runs.sort(key=lambda run: -run[3])
    with open(os.path.join(build, "uncovered.txt"), "w") as handle:
        handle.write("# unhit statement lines, largest runs first\n")
        for name, first, last, count in runs:
            handle.write(f"{name}:{first}-{last} {count} lines  {source_line(name, first)}\n")
        handle.write("# unhit branch arms\n")
        for name in rtl:
            for (line, column, _, kind), count in sorted(arms[name].items()):
                if count == 0:
                    handle.write(f"{name}:{line}:{column} {kind}  {source_line(name, line)}\n")
    say()
    say("largest unhit runs of statement lines:")
    for name, first, last, count in runs[:12]:
        say(f"  {name}:{first}-{last} ({count} lines)")
    say(f"all unhit lines and arms are in {build}/uncovered.txt, annotated sources in {annotated}")

    say(f"wall time {time.time() - start:.0f} s")
    for failure in failures:
        say(f"coverage: {failure}")
    say(f"coverage: {'FAILED' if failures else 'passed'}")
    with open(os.path.join(build, "summary.txt"), "w") as handle:
        handle.write("\n".join(report) + "\n")
    return 1 if failures else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except CoverageError as error:
        print(f"coverage: {error}")
        sys.exit(1)
