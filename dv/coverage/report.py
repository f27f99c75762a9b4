#!/usr/bin/env python3
"""Line, branch and cover point figures of one build from Verilator coverage data."""

import argparse
import fnmatch
import glob
import os
import re
import subprocess
import sys
import tempfile

TARGET = 90.0
BRANCH_ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
RECORD = re.compile(r"^C '(.*)' (\d+)$")


def fail(message):
    print(f"coverage: {message}", file=sys.stderr)
    sys.exit(2)


def read_table(path, columns):
    rows = []
    with open(path, encoding="utf-8") as table:
        for number, line in enumerate(table, 1):
            line = line.rstrip("\n")
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.split("\t")
            if len(fields) != columns or not all(field.strip() for field in fields):
                fail(f"{path}:{number}: expected {columns} tab-separated fields")
            rows.append([field.strip() for field in fields])
    return rows


def merge(files, merged):
    # verilator_coverage adds the counts of points that match in every field.
    result = subprocess.run(["verilator_coverage", "--write", merged] + files,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0 or not os.path.exists(merged):
        fail("verilator_coverage could not merge the data:\n" + result.stdout)


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as data:
        first = data.readline()
        if not first.startswith("# SystemC::Coverage"):
            fail(f"{path} is not a coverage data file")
        for line in data:
            line = line.rstrip("\n")
            match = RECORD.match(line)
            if not match:
                fail(f"unparsed line in {path}: {line[:120]}")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            points.append((fields, int(match.group(2))))
    return points


def source_lines(repo, path, cache):
    if path not in cache:
        try:
            with open(os.path.join(repo, path), encoding="utf-8") as source:
                cache[path] = source.read().split("\n")
        except OSError:
            fail(f"source {path} named by the data is missing")
    return cache[path]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True, help="build name for the report (a or e)")
    parser.add_argument("--repo", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--known", required=True, help="listed shortfalls and missed cover points")
    parser.add_argument("--missed", help="file to write the missed lines and branches to")
    parser.add_argument("data", nargs="+", help="folders of coverage data files")
    args = parser.parse_args()
    build = args.build
    repo = os.path.realpath(args.repo)

    # DATA
    files = []
    for folder in args.data:
        if not os.path.isdir(folder):
            fail(f"PV-{build.upper()}: data folder {folder} is missing")
        found = sorted(glob.glob(os.path.join(folder, "*.dat")))
        if not found:
            fail(f"PV-{build.upper()}: no coverage data in {folder}")
        files += found
    with tempfile.TemporaryDirectory() as scratch:
        merged = os.path.join(scratch, "merged.dat")
        merge(files, merged)
        points = read_points(merged)

    exclusions = [row for row in read_table(args.exclusions, 5) if row[0] in (build, "both")]
    known = [row for row in read_table(args.known, 4) if row[0] in (build, "both")]
    used = set()

    # RTL LINES AND BRANCHES, COUNTED ONCE PER SOURCE POSITION OVER ALL INSTANCES
    sources = {}
    code = {}
    cover = {}
    for fields, count in points:
        kind = fields.get("t", "")
        if kind in ("line", "branch"):
            path = fields.get("f", "")
            if os.path.isabs(path):
                path = os.path.relpath(os.path.realpath(path), repo)
            if not path.startswith("rtl/"):
                continue
            key = (path, int(fields.get("l", "0")), fields.get("n", ""), kind, fields.get("o", ""))
            code[key] = code.get(key, 0) + count
        elif kind in ("covergroup", "user"):
            name = fields.get("h", "")
            if kind == "covergroup":
                name = fields.get("page", "").split("/", 1)[-1] + "." + name.split(".", 1)[-1]
            cover[name] = cover.get(name, 0) + count
    if not code:
        fail(f"PV-{build.upper()}: the data holds no RTL line or branch points")
    if not cover:
        fail(f"PV-{build.upper()}: the data holds no cover points")

    # A kind may name Verilator's point kinds after a slash (code/case,if).
    def excluded(metric, path, line, arm):
        text = source_lines(repo, path, sources)[line - 1] if line > 0 else ""
        for index, (_, kind, where, pattern, _) in enumerate(exclusions):
            kind, _, arms = kind.partition("/")
            if kind not in (metric, "code") or not fnmatch.fnmatchcase(path, where):
                continue
            if arms and arm not in arms.split(","):
                continue
            if pattern == "*" or pattern in text:
                used.add(index)
                return True
        return False

    figures = {}
    missed = []
    for metric in ("line", "branch"):
        total = hit = skipped = 0
        for (path, line, column, kind, arm), count in sorted(code.items()):
            if metric == "line" and kind != "line":
                continue
            if metric == "branch" and arm not in BRANCH_ARMS:
                continue
            if excluded(metric, path, line, arm):
                skipped += 1
                continue
            total += 1
            if count:
                hit += 1
            else:
                missed.append(f"{metric}\t{path}:{line}\t{arm}")
        if not total:
            fail(f"PV-{build.upper()}: no {metric} points left after exclusions")
        figures[metric] = (100.0 * hit / total, hit, total, skipped)

    # COVER POINTS
    cover_rows = []
    for name in sorted(cover):
        state = "hit" if cover[name] else "missed"
        for index, (_, kind, where, pattern, reason) in enumerate(exclusions):
            if kind == "cover" and fnmatch.fnmatchcase(name, where):
                used.add(index)
                state = "excluded" if not cover[name] else "hit, but excluded"
                break
        cover_rows.append((name, cover[name], state))

    # REPORT
    status = 0
    print(f"PV-{build.upper()} coverage over {len(files)} runs")
    for metric, (percent, hit, total, skipped) in figures.items():
        print(f"  {metric:6s} {percent:6.2f} %  ({hit} of {total} points, {skipped} excluded)")
    print(f"  cover points ({sum(1 for row in cover_rows if row[2] == 'hit')} hit of "
          f"{sum(1 for row in cover_rows if row[2] != 'excluded')}):")
    for name, count, state in cover_rows:
        print(f"    {state:9s} {count:9d}  {name}")

    known_used = set()

    def listed(kind, what):
        for index, row in enumerate(known):
            if row[1] == kind and fnmatch.fnmatchcase(what, row[2]):
                known_used.add(index)
                return row[3]
        return None

    for metric, (percent, _, _, _) in figures.items():
        if percent >= TARGET:
            continue
        reason = listed(metric, "target")
        if reason:
            print(f"KNOWN PV-{build.upper()} {metric} coverage {percent:.2f} % is under {TARGET:.0f} %: {reason}")
        else:
            print(f"FAIL PV-{build.upper()} {metric} coverage {percent:.2f} % is under {TARGET:.0f} %")
            status = 1
    for name, _, state in cover_rows:
        if state == "missed":
            reason = listed("cover", name)
            if reason:
                print(f"KNOWN PV-{build.upper()} cover point {name} missed: {reason}")
            else:
                print(f"FAIL PV-{build.upper()} cover point {name} missed")
                status = 1
        elif state == "hit, but excluded":
            print(f"FAIL PV-{build.upper()} cover point {name} is excluded but was hit")
            status = 1
    for index, row in enumerate(known):
        if index not in known_used:
            print(f"NOTE PV-{build.upper()} known row no longer needed: {' '.join(row[1:3])}")
    for index, row in enumerate(exclusions):
        if index not in used:
            print(f"FAIL PV-{build.upper()} exclusion matches nothing: {' '.join(row[1:4])}")
            status = 1

    if args.missed:
        with open(args.missed, "w", encoding="utf-8") as out:
            out.write("\n".join(missed) + "\n")
        print(f"  missed lines and branches: {args.missed}")
    print(f"PV-{build.upper()} coverage: {'PASS' if status == 0 else 'FAIL'}")
    return status


if __name__ == "__main__":
    sys.exit(main())
