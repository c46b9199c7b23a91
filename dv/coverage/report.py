#!/usr/bin/env python3

import argparse
import re
import sys
from collections import defaultdict

TARGET = 90.0
BRANCH_LINE_KINDS = {"case", "if", "elsif", "else"}


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as data:
        for text in data:
            match = re.match(r"C '(.*)' (\d+)\s*$", text)
            if not match:
                continue
            fields = {}
            for pair in match.group(1).split("\x01")[1:]:
                key, _, value = pair.partition("\x02")
                fields[key] = value
            points.append((fields, int(match.group(2))))
    return points


def span(text, first):
    lines = set()
    if not text:
        return {first}
    for part in text.split(","):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_exclusions(path):
    exclusions = []
    with open(path, encoding="utf-8") as listing:
        for number, text in enumerate(listing, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = re.match(r'(rtl/\S+):(\d+)(?:-(\d+))?\s+"([^"]+)"\s+(\S.*)$', text)
            if not match:
                sys.exit(f'{path}:{number}: expected file:line[-line], "text of the first line" and a reason')
            first = int(match.group(2))
            last = int(match.group(3) or first)
            # a row whose first line no longer holds its text has moved with the rtl
            try:
                with open(match.group(1), encoding="utf-8") as source:
                    lines = source.read().splitlines()
            except OSError:
                sys.exit(f"{path}:{number}: cannot read {match.group(1)}")
            if first > len(lines) or match.group(4) not in lines[first - 1]:
                sys.exit(f'{path}:{number}: {match.group(1)}:{first} no longer holds "{match.group(4)}"')
            exclusions.append([match.group(1), first, last, match.group(5), 0])
    return exclusions


def read_build_exclusions(path):
    # rtl ranges kept out of the build by coverage_off, each under its reason
    ranges = []
    reason = ""
    with open(path, encoding="utf-8") as config:
        for number, text in enumerate(config, 1):
            text = text.strip()
            if text.startswith("//"):
                reason = (reason + " " + text[2:].strip()).strip()
                continue
            match = re.match(r'coverage_off\s+-file\s+"(rtl/[^"]+)"(?:\s+-lines\s+(\d+)(?:-(\d+))?)?', text)
            if match:
                if not match.group(2) or not reason:
                    sys.exit(f"{path}:{number}: an rtl range needs its lines and a reason above it")
                ranges.append((match.group(1), match.group(2), match.group(3) or match.group(2), reason))
            if not text.startswith("//"):
                reason = ""
    return ranges


def read_not_hit(path):
    # point names in the first column of the table titled "Cover points not hit"
    names = set()
    inside = False
    with open(path, encoding="utf-8") as document:
        for text in document:
            if text.startswith(".. list-table:: Cover points not hit"):
                inside = True
                continue
            if inside and text.strip() and not text.startswith(" "):
                break
            match = re.match(r"\s*\* - ``(\w+)``", text)
            if inside and match:
                names.add(match.group(1))
    if not inside:
        sys.exit(f"{path}: no table titled Cover points not hit")
    return names


def declared_points(path):
    with open(path, encoding="utf-8") as source:
        return set(re.findall(r"^\s*(\w+): cover property", source.read(), re.MULTILINE))


def excluded(exclusions, name, line):
    for entry in exclusions:
        if entry[0] == name and entry[1] <= line <= entry[2]:
            entry[4] += 1
            return True
    return False


def unit_of(name):
    parts = name.split("/")
    return parts[1] if len(parts) > 2 else "."


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def count_points(points, exclusions):
    lines = defaultdict(int)
    branches = defaultdict(int)
    for fields, count in points:
        name = fields.get("f", "")
        if not name.startswith("rtl/"):
            continue
        kind = fields.get("t")
        first = int(fields.get("l", "0"))
        comment = fields.get("o", "")
        if kind == "branch" or (kind == "line" and comment in BRANCH_LINE_KINDS):
            if not excluded(exclusions, name, first):
                key = (name, first, fields.get("n"), comment)
                branches[key] = max(branches[key], count)
        if kind == "line":
            for line in span(fields.get("S"), first):
                if not excluded(exclusions, name, line):
                    lines[(name, line)] = max(lines[(name, line)], count)
    return lines, branches


def unit_table(lines, branches):
    table = defaultdict(lambda: [0, 0, 0, 0])
    for (name, _), count in lines.items():
        table[unit_of(name)][0] += count > 0
        table[unit_of(name)][1] += 1
    for (name, *_), count in branches.items():
        table[unit_of(name)][2] += count > 0
        table[unit_of(name)][3] += 1
    return table


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--merged", required=True)
    parser.add_argument("--build", action="append", default=[], metavar="NAME=FILE")
    parser.add_argument("--target", action="append", default=[], metavar="NAME=FILE[,FILE]")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--config", required=True)
    parser.add_argument("--left-out", action="append", default=[], metavar="BUILD/RUN")
    parser.add_argument("--holes", metavar="FILE")
    parser.add_argument("--points", required=True, help="source of the cover points")
    parser.add_argument("--not-hit", required=True, help="document listing the points allowed to miss")
    args = parser.parse_args()

    exclusions = read_exclusions(args.exclusions)
    build_exclusions = read_build_exclusions(args.config)

    # a line or branch counts as hit in any module specialization
    lines, branches = count_points(read_points(args.merged), exclusions)
    table = unit_table(lines, branches)
    print(f"{'unit':<12} {'lines':>20} {'branches':>20}")
    totals = [0, 0, 0, 0]
    for unit in sorted(table):
        row = table[unit]
        totals = [a + b for a, b in zip(totals, row)]
        print(f"{'rtl/' + unit:<12} {row[0]:>6}/{row[1]:<6} {percent(row[0], row[1]):5.1f}%"
              f" {row[2]:>6}/{row[3]:<6} {percent(row[2], row[3]):5.1f}%")
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    print(f"{'total':<12} {totals[0]:>6}/{totals[1]:<6} {line_total:5.1f}%"
          f" {totals[2]:>6}/{totals[3]:<6} {branch_total:5.1f}%")

    if args.holes:
        with open(args.holes, "w", encoding="utf-8") as holes:
            for name, line in sorted(key for key, count in lines.items() if count == 0):
                holes.write(f"line {name}:{line}\n")
            unhit = [key for key, count in branches.items() if count == 0]
            for name, line, _, comment in sorted(unhit, key=lambda key: (key[0], key[1], str(key[2]))):
                holes.write(f"branch {name}:{line} {comment}\n")

    print(f"excluded from the builds: {len(build_exclusions)} ranges")
    for name, first, last, reason in build_exclusions:
        print(f"  {name}:{first}-{last} {reason}")
    unused = [entry for entry in exclusions if entry[4] == 0]
    print(f"exclusions: {len(exclusions)} ranges, {len(unused)} matching no point")
    for entry in unused:
        print(f"  no point in {entry[0]}:{entry[1]}-{entry[2]}")

    # cover points by build, named by their labels
    covers = defaultdict(dict)
    for build in args.build:
        label, _, path = build.partition("=")
        for fields, count in read_points(path):
            if fields.get("t") != "user" or not fields.get("f", "").startswith("dv/"):
                continue
            point = fields.get("o", "?").split(".")[-1]
            covers[point][label] = covers[point].get(label, 0) + count
    labels = [build.partition("=")[0] for build in args.build]
    for point in declared_points(args.points):
        covers.setdefault(point, {})
    listed = read_not_hit(args.not_hit)
    missed = []
    print(f"{'cover point':<30}" + "".join(f" {label:>9}" for label in labels))
    for point in sorted(covers):
        counts = covers[point]
        print(f"{point:<30}" + "".join(
            f" {counts[label] if label in counts else '-':>9}" for label in labels))
        if sum(counts.values()) == 0:
            missed.append(point)
    print(f"cover points: {len(covers) - len(missed)} hit, {len(missed)} missed"
          + (f" ({', '.join(missed)})" if missed else ""))
    unlisted = [point for point in missed if point not in listed]
    for point in sorted(listed - set(covers)):
        print(f"  listed as not hit, but no such point: {point}")
    for point in sorted(listed & set(covers) - set(missed)):
        print(f"  listed as not hit, but hit: {point}")

    print(f"runs left out as known failures: {len(args.left_out)}"
          + (f" ({', '.join(args.left_out)})" if args.left_out else ""))

    # the target applies to each shipped build over its own code
    missed_builds = []
    print(f"{'build':<12} {'lines':>20} {'branches':>20}")
    for target in args.target:
        label, _, paths = target.partition("=")
        points = [point for path in paths.split(",") for point in read_points(path)]
        build_lines, build_branches = count_points(points, [list(entry) for entry in exclusions])
        totals = [0, 0, 0, 0]
        for row in unit_table(build_lines, build_branches).values():
            totals = [a + b for a, b in zip(totals, row)]
        line_share = percent(totals[0], totals[1])
        branch_share = percent(totals[2], totals[3])
        print(f"{label:<12} {totals[0]:>6}/{totals[1]:<6} {line_share:5.1f}%"
              f" {totals[2]:>6}/{totals[3]:<6} {branch_share:5.1f}%")
        if line_share < TARGET or branch_share < TARGET:
            missed_builds.append(f"{label} lines {line_share:.1f}%, branches {branch_share:.1f}%")

    if unlisted:
        print(f"COVER POINTS MISSED and not listed in {args.not_hit}: {', '.join(unlisted)}")
    if missed_builds:
        print(f"TARGET MISSED ({TARGET:.0f}% of lines and branches in each build): "
              + "; ".join(missed_builds))
    if unlisted or missed_builds:
        sys.exit(1)
    print(f"target met: every missed cover point listed, every build at {TARGET:.0f}% of lines and branches or more,"
          f" all builds together lines {line_total:.1f}%, branches {branch_total:.1f}%")

if __name__ == "__main__":
    main()
