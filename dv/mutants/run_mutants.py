#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
RESULT = re.compile(r"^(\S+): (\d+) passed, (\d+) failed\s*$", re.M)


def load_rows():
    with open(TABLE) as handle:
        return [line.rstrip("\n").split("\t") for line in handle if not line.startswith("#")]


def test_commands():
    commands = {}
    with open(os.path.join(ROOT, "dv", "tests.txt")) as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith("#"):
                name, target, command = [field.strip() for field in line.split("|", 2)]
                commands[name] = (target, command)
    return commands


# the other modules are unchanged, so they stay black boxes in the proof
EQY = """[gold]
read_slang {gold} --top {top} {boxes}
prep -top {top}
memory_map

[gate]
read_slang {gate} --top {top} {boxes}
prep -top {top}
memory_map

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
    command = ["eqy", "-j", str(os.cpu_count() or 2), "-f", config, "-d", os.path.join(tree, "eqy")]
    run = subprocess.run(command, cwd=tree, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                         text=True)
    with open(os.path.join(tree, "mutant.log"), "w") as handle:
        handle.write(run.stdout)
    proved = run.returncode == 0 and "Successfully proved designs equivalent" in run.stdout
    return "equivalent (eqy)" if proved else "survived (equivalence not proved)"


def run_one(row, commands, build, makeflags):
    ident, path, number, old, new, test = row[:6]
    if test == "waived":
        return ident, "waived, " + row[6]
    tree = os.path.join(build, ident)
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
    build_run = subprocess.run(f"make -s {target}", shell=True, cwd=tree, env=env,
                               stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if build_run.returncode != 0:
        return ident, "not built"
    try:
        run = subprocess.run(command, shell=True, cwd=tree, env=env, timeout=1200,
                             stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    except subprocess.TimeoutExpired:
        return ident, "survived (wall-clock time-out is not a kill)"
    with open(os.path.join(tree, "mutant.log"), "w") as handle:
        handle.write(run.stdout)
    counts = RESULT.findall(run.stdout)
    if run.returncode != 0 or not counts or any(int(failed) for _, _, failed in counts):
        return ident, "killed"
    return ident, "survived"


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
    rows = [row for row in load_rows() if row[5] and (not args.ids or row[0] in args.ids)]
    descriptor, makeflags = job_server(build, args.jobs)
    with ThreadPoolExecutor(args.jobs) as pool:
        results = list(pool.map(lambda row: run_one(row, commands, build, makeflags), rows))
    os.close(descriptor)
    passed = failed = waived = 0
    for (ident, verdict), row in zip(results, rows):
        print(f"{ident} {row[1]}:{row[2]} {row[5] if row[5] != 'waived' else ''}: {verdict}")
        if verdict.startswith("waived"):
            waived += 1
        elif verdict in ("killed", "equivalent (eqy)"):
            passed += 1
        else:
            failed += 1
    if waived > 2:
        print(f"more than two mutants are waived ({waived})")
        failed += 1
    print(f"mutants: {passed} passed, {failed} failed, {waived} skipped")
    return 0 if rows and not failed else 1


if __name__ == "__main__":
    sys.exit(main())
