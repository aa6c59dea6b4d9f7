#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
PLANTED = os.path.join(ROOT, "dv", "mutants", "planted.tsv")
RESULT = re.compile(r"^(\S+): (\d+) passed, (\d+) failed\s*$", re.M)
# a failed check as each testbench prints it: top level, control and unit testbenches
FAILED_CHECK = re.compile(r"^(\[\d+\] |tb_\w+: )?FAIL ")
RUN_TIMEOUT = 1200


def load_rows(table=TABLE):
    with open(table) as handle:
        return [(number, line.rstrip("\n").split("\t")) for number, line in enumerate(handle, 1)
                if line.strip() and not line.startswith("#")]


# every row names a test of dv/tests.txt, an eqy proof or a waiver with its reason
def row_error(row, commands):
    if len(row) < 6 or not all(row[:6]) or not row[2].isdigit():
        return "expected id, file, line, old text, new text and test"
    if row[5] == "waived":
        return None if len(row) > 6 and row[6] else "waiver without a reason"
    if row[5].startswith("eqy "):
        return None if len(row[5].split()) == 2 else "expected eqy and one module"
    return None if row[5] in commands else f"no test {row[5]} in dv/tests.txt"


# every planted bug names a test of dv/tests.txt, which must fail on it
def planted_error(row, commands):
    if len(row) != 6 or not all(row) or not row[2].isdigit() or not re.fullmatch(r"P\d{2,}", row[0]):
        return "expected id P01, P02, ..., file, line, old text, new text and test"
    return None if row[5] in commands else f"no test {row[5]} in dv/tests.txt"


def test_commands():
    commands = {}
    with open(os.path.join(ROOT, "dv", "tests.txt")) as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith("#"):
                name, target, command = [field.strip() for field in line.split("|", 2)]
                commands[name] = (target, command)
    return commands


# The other modules are unchanged, so they stay black boxes in the proof. Joining the matched nets
# into the partitions that read them leaves tens of partitions instead of hundreds, each with a sby
# run of its own, and cuts the proof time four to ten times.
EQY = """[gold]
read_slang {gold} --top {top} {boxes}
prep -top {top}
memory_map

[gate]
read_slang {gate} --top {top} {boxes}
prep -top {top}
memory_map

[collect *]
join *

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
"""


def prove_equivalent(tree, top):
    with open(os.path.join(ROOT, "rtl", "vdf_top.f")) as handle:
        files = [line.strip() for line in handle if line.strip()]
    modules = []
    for name in files:
        with open(os.path.join(ROOT, name)) as handle:
            modules += re.findall(r"^module\s+(\w+)", handle.read(), re.M)
    boxes = " ".join(f"--blackboxed-module {module}" for module in modules if module != top)
    config = os.path.join(tree, "mutant.eqy")
    with open(config, "w") as handle:
        handle.write(EQY.format(top=top, boxes=boxes,
                                gold=" ".join(os.path.join(ROOT, f) for f in files),
                                gate=" ".join(os.path.join(tree, f) for f in files)))
    command = ["eqy", "-j", str(len(os.sched_getaffinity(0))), "-f", config, "-d", os.path.join(tree, "eqy")]
    run = subprocess.run(command, cwd=tree, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                         text=True)
    with open(os.path.join(tree, "mutant.log"), "w") as handle:
        handle.write(run.stdout)
    proved = run.returncode == 0 and "Successfully proved designs equivalent" in run.stdout
    return "equivalent (eqy)" if proved else "survived (equivalence not proved)"


def stop(process):
    try:
        os.killpg(process.pid, signal.SIGKILL)
    except ProcessLookupError:
        pass


# A finished copy keeps only its log, because the builds of a hundred copies would fill the disk.
def run_one(row, commands, main_build, build, makeflags):
    tree = os.path.join(build, row[0])
    try:
        return mutate_and_run(row, tree, commands, main_build, makeflags)
    except Exception as error:
        return row[0], f"error ({type(error).__name__}: {error})"
    finally:
        shutil.rmtree(os.path.join(tree, "build"), ignore_errors=True)
        shutil.rmtree(os.path.join(tree, "eqy"), ignore_errors=True)


def mutate_and_run(row, tree, commands, main_build, makeflags):
    ident, path, number, old, new, test = row[:6]
    if test == "waived":
        return ident, "waived, " + row[6]
    shutil.rmtree(tree, ignore_errors=True)
    shutil.copytree(ROOT, tree, ignore=shutil.ignore_patterns("build", ".git"))
    target = os.path.join(tree, path)
    with open(target) as handle:
        lines = handle.readlines()
    index = int(number) - 1
    if index >= len(lines) or lines[index].strip() != old:
        # edits above the line move it; a unique copy of its text is the same line
        matches = [i for i, line in enumerate(lines) if line.strip() == old]
        if len(matches) != 1:
            return ident, "line gone"
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new + "\n"
    with open(target, "w") as handle:
        handle.writelines(lines)
    if test.startswith("eqy "):
        return ident, prove_equivalent(tree, test.split()[1])
    env = dict(os.environ, BUILD=os.path.join(tree, "build"), MAKEFLAGS=makeflags)
    target, command = commands[test]

    # the vector files depend on their generators alone, so those of the main build serve every copy
    for vectors in re.findall(r"\+vectors=\$BUILD/(\S+)", command):
        made = os.path.join(main_build, vectors)
        if os.path.exists(made):
            os.makedirs(os.path.dirname(os.path.join(env["BUILD"], vectors)), exist_ok=True)
            shutil.copy2(made, os.path.join(env["BUILD"], vectors))
    start = time.time()
    build_run = subprocess.run(f"make -s {target}", shell=True, cwd=tree, env=env,
                               stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if build_run.returncode != 0:
        with open(os.path.join(tree, "mutant.log"), "w") as handle:
            handle.write(build_run.stdout)
        lines = build_run.stdout.strip().splitlines()
        first = next((line for line in lines if re.search(r"error|No space|Killed", line, re.I)), lines[-1] if lines else "no output")
        return ident, f"not built ({first.strip()[:200]})"
    built = time.time()
    # the first failed check decides the verdict, so the run stops there; stdbuf makes the
    # testbench print line by line, where it would otherwise hold its output until exit
    log = []
    process = subprocess.Popen(f"stdbuf -oL {command}", shell=True, cwd=tree, env=env, stdin=subprocess.DEVNULL,
                               stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               errors="replace", start_new_session=True)
    timed_out = threading.Event()
    timer = threading.Timer(RUN_TIMEOUT, lambda: timed_out.set() or stop(process))
    timer.start()
    first_failure = None
    for line in process.stdout:
        log.append(line)
        if FAILED_CHECK.match(line):
            first_failure = line
            stop(process)
            break
    process.stdout.close()
    code = process.wait()
    timer.cancel()
    with open(os.path.join(tree, "mutant.log"), "w") as handle:
        handle.writelines(log)
    if timed_out.is_set() and not first_failure:
        return ident, "survived (wall-clock time-out is not a kill)"
    output = "".join(log)
    counts = RESULT.findall(output)
    seconds = f" (build {built - start:.0f} s, run {time.time() - built:.0f} s)"
    if first_failure or code != 0 or not counts or any(int(failed) for _, _, failed in counts):
        return ident, "killed" + seconds
    return ident, "survived" + seconds


# The mutant builds join one job server, so that a late build can compile on the slots that
# finished mutants leave free. Each make also runs one job of its own.
def job_server(build, jobs):
    path = os.path.join(build, "jobserver")
    if os.path.exists(path):
        os.remove(path)
    os.mkfifo(path)
    descriptor = os.open(path, os.O_RDWR | os.O_NONBLOCK)
    os.write(descriptor, b"+" * max(0, jobs - 1))
    return descriptor, f"-j{jobs} --jobserver-auth=fifo:{path}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*", help="mutant ids, all rows with a test by default")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)) or os.cpu_count() or 1)
    args = parser.parse_args()
    main_build = os.environ.get("BUILD", os.path.join(ROOT, "build"))
    build = os.path.join(main_build, "mutants")
    os.makedirs(build, exist_ok=True)

    # the compiler cache of the main build serves every generated file that a mutant leaves unchanged
    os.environ.setdefault("CCACHE_DIR", os.path.join(os.path.abspath(main_build), "ccache"))
    commands = test_commands()
    rows = load_rows()
    errors = [f"{os.path.relpath(TABLE, ROOT)}:{number}: {row_error(row, commands)}"
              for number, row in rows if row_error(row, commands)]
    planted = [(number, row) for number, row in load_rows(PLANTED) if not args.ids or row[0] in args.ids]
    errors += [f"{os.path.relpath(PLANTED, ROOT)}:{number}: {planted_error(row, commands)}"
               for number, row in planted if planted_error(row, commands)]
    if not args.ids and not planted:
        errors.append(f"{os.path.relpath(PLANTED, ROOT)}: no rows")
    if errors:
        print("\n".join(errors))
        return 1
    planted_ids = {row[0] for _, row in planted}
    rows = [row for _, row in rows if not args.ids or row[0] in args.ids] + [row for _, row in planted]

    # the proofs and the builds of the top-level testbench are the longest, so they start first
    rows.sort(key=lambda row: 0 if row[5].startswith("eqy ") else 1 if commands.get(row[5], ("",))[0] == "top-tb" else 2)
    descriptor, makeflags = job_server(build, args.jobs)
    passed = failed = waived = caught = missed = 0
    with ThreadPoolExecutor(args.jobs) as pool:
        for (ident, verdict), row in zip(pool.map(lambda row: run_one(row, commands, main_build, build, makeflags), rows), rows):
            if ident in planted_ids:
                verdict = verdict.replace("killed", "caught", 1) if verdict.startswith("killed") else "missed, " + verdict
            print(f"{ident} {row[1]}:{row[2]} {row[5] if row[5] != 'waived' else ''}: {verdict}", flush=True)
            if verdict.startswith("caught"):
                caught += 1
            elif verdict.startswith("missed"):
                missed += 1
            elif verdict.startswith("waived"):
                waived += 1
            elif verdict.startswith("killed") or verdict == "equivalent (eqy)":
                passed += 1
            else:
                failed += 1
    os.close(descriptor)
    if waived > 2:
        print(f"more than two mutants are waived ({waived})")
        failed += 1
    print(f"mutants: {passed} passed, {failed} failed, {waived} skipped")
    print(f"planted bugs: {caught} caught, {missed} missed")
    return 0 if rows and not failed and not missed else 1


if __name__ == "__main__":
    sys.exit(main())
