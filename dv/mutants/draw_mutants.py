#!/usr/bin/env python3
import argparse
import os
import re
import subprocess

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")

# fault operators, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" <= ", " < "),
    (" >= ", " > "),
    (" < ", " <= "),
    (" > ", " >= "),
    (" + 1", " + 2"),
    (" - 1", " - 2"),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " & "),
    (" + ", " - "),
    (" - ", " + "),
    ("if (", "if (!"),
]

SKIP = re.compile(r"^\s*(//|input|output|logic|localparam|parameter|typedef|import|module|end|begin|"
                  r"`|assert|property|a_|[a-z_]+:\s*assert|\)|\()")


# line numbers that a change since the given revision added to a file
def added_lines(path, since):
    diff = subprocess.run(["git", "diff", "-U0", since, "--", path], cwd=ROOT, capture_output=True,
                          text=True, check=True).stdout
    added = set()
    for start, count in re.findall(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        added.update(range(int(start), int(start) + (int(count) if count else 1)))
    return added


def candidates(unit_files, since=None):
    lines = []
    for path in unit_files:
        added = added_lines(path, since) if since else None
        in_assertions = False
        with open(os.path.join(ROOT, path)) as handle:
            for number, text in enumerate(handle, 1):
                if "`ifndef SYNTHESIS" in text:
                    in_assertions = True
                if "`endif" in text:
                    in_assertions = False
                    continue
                if in_assertions or SKIP.match(text) or "<=" not in text and "=" not in text \
                        and "if (" not in text:
                    continue
                if added is not None and number not in added:
                    continue
                if mutate(text.rstrip("\n")) is not None:
                    lines.append(f"{path}:{number}")
    return lines


# the left side of an assignment, which no operator may touch
ASSIGNED = re.compile(r"^\s*(assign\s+)?[\w\[\]\.:+*' ]+?\s(<=|=)\s")


def split_target(text):
    match = ASSIGNED.match(text)
    return (text[:match.end()], text[match.end():]) if match else ("", text)


def mutate(text):
    target, text = split_target(text)
    result = mutate_expression(text)
    return None if result is None else target + result


def inside_parentheses(text, position):
    return text[:position].count("(") > text[:position].count(")")


def mutate_expression(text):
    for old, new in OPERATORS:
        if old == " <= ":
            # only a comparison, never a nonblocking assignment
            spots = [m.start() for m in re.finditer(" <= ", text) if inside_parentheses(text, m.start())]
            if spots:
                return text[:spots[0]] + new + text[spots[0] + len(old):]
            continue
        if old in (" + 1", " - 1"):
            # a plain one, not the start of a sized literal or a longer number
            match = re.search(re.escape(old) + r"(?![\d'])", text)
            if match:
                return text[:match.start()] + new + text[match.end():]
            continue
        if old in text:
            if old == "if (":
                start = text.index("if (") + 4
                depth, end = 1, start
                while end < len(text) and depth:
                    depth += {"(": 1, ")": -1}.get(text[end], 0)
                    end += 1
                return text[:start] + "!(" + text[start:end - 1] + ")" + text[end - 1:]
            return text.replace(old, new, 1)
    return None


def draw(lines, count, seed):
    with open(os.path.join(ROOT, "build", "shuf-seed"), "w") as handle:
        handle.write(seed * 4096)
    run = subprocess.run(["shuf", "-n", str(count), "--random-source",
                          os.path.join(ROOT, "build", "shuf-seed")],
                         input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return run.stdout.split()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--control", nargs="+", required=True, help="control-logic files")
    parser.add_argument("--datapath", nargs="+", default=[],
                        help="datapath files, left out for a change that added no datapath line")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="vilaine")
    parser.add_argument("--since", help="draw only from lines added since this revision")
    parser.add_argument("--test", action="append", default=[],
                        help="file=test pairs naming the test that runs each file's mutants")
    args = parser.parse_args()
    tests = dict(item.split("=") for item in args.test)
    os.makedirs(os.path.join(ROOT, "build"), exist_ok=True)
    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            rows = [line.rstrip("\n").split("\t") for line in handle if not line.startswith("#")]
    taken = {(row[1], row[2]) for row in rows}
    picked = []
    control_share = args.count // 2 if args.datapath else args.count
    for group, share in ((args.control, control_share), (args.datapath, args.count - control_share)):
        pool = [line for line in candidates(group, args.since) if tuple(line.split(":")) not in taken]
        picked += draw(pool, share, args.seed)
    # ids of rows that left the table are not given again
    history = subprocess.run(["git", "log", "-p", "--", os.path.relpath(TABLE, ROOT)], cwd=ROOT,
                             capture_output=True, text=True).stdout
    used = [int(row[0][1:]) for row in rows] + [int(ident) for ident in re.findall(r"^[-+]M(\d+)\t", history, re.M)]
    next_id = max(used, default=0) + 1
    with open(TABLE, "a") as handle:
        if not rows:
            handle.write("# deliberate test bugs, applied one at a time to a copy of the tree\n")
            handle.write("# id\tfile\tline\told text\tnew text\ttest\n")
        for item in picked:
            path, number = item.split(":")
            with open(os.path.join(ROOT, path)) as source:
                text = source.readlines()[int(number) - 1].rstrip("\n")
            new = mutate(text)
            test = tests.get(os.path.basename(path), "")
            handle.write(f"M{next_id:02d}\t{path}\t{number}\t{text.strip()}\t{new.strip()}\t{test}\n")
            next_id += 1


if __name__ == "__main__":
    main()
