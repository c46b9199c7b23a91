#!/usr/bin/env python3

import argparse
import re
import sys
from collections import defaultdict

TARGET = 90.0
BRANCH_LINE_KINDS = {"case", "if", "elsif", "else"}
ARMS = BRANCH_LINE_KINDS | {"cond_then", "cond_else"}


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


def read_exclusions(path, moved, faults):
    # A row whose first line no longer holds its text follows the text to the
    # one line of its file that holds it, and its range moves with it. A row
    # whose text is gone or on several lines cannot be placed, so it is
    # collected as a fault and fails the report.
    exclusions = []
    sources = {}
    with open(path, encoding="utf-8") as listing:
        for number, text in enumerate(listing, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = re.match(r'(rtl/[^\s:]+):(\d+)(?:-(\d+))?(?::(\w+))?\s+"([^"]+)"\s+(\S.*)$', text)
            if not match:
                sys.exit(f'{path}:{number}: expected file:line[-line][:arm], "text of the first line" and a reason')
            name, quoted, arm = match.group(1), match.group(5), match.group(4)
            if arm and arm not in ARMS:
                sys.exit(f"{path}:{number}: unknown arm {arm}, expected one of {', '.join(sorted(ARMS))}")
            first = int(match.group(2))
            last = int(match.group(3) or first)
            if last < first:
                sys.exit(f"{path}:{number}: range {first}-{last} ends before it starts")
            if name not in sources:
                try:
                    with open(name, encoding="utf-8") as source:
                        sources[name] = source.read().splitlines()
                except OSError:
                    sys.exit(f"{path}:{number}: cannot read {name}")
            lines = sources[name]
            if first > len(lines) or quoted not in lines[first - 1]:
                places = [index for index, line in enumerate(lines, 1) if quoted in line]
                if not places:
                    faults.append(f'{path}:{number}: stale, {name} no longer holds "{quoted}"')
                    continue
                if len(places) > 1:
                    faults.append(f'{path}:{number}: ambiguous, {name}:{first} no longer holds "{quoted}"'
                                  f" and lines {', '.join(map(str, places))} do")
                    continue
                shift = places[0] - first
                moved.append(f"{path}:{number}: {name}:{first}-{last} moved to {first + shift}-{last + shift}")
                first, last = first + shift, last + shift
            exclusions.append([name, first, last, match.group(6), 0, arm])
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


def excluded(exclusions, name, line, comment):
    # a row that names an arm leaves out only that arm of its first line, with
    # every point on the lines below
    for entry in exclusions:
        if entry[0] == name and entry[1] <= line <= entry[2] and (line > entry[1] or entry[5] in (None, comment)):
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
            if not excluded(exclusions, name, first, comment):
                key = (name, first, fields.get("n"), comment)
                branches[key] = max(branches[key], count)
        if kind == "line":
            # the lines of an excluded arm go with it, also below its row's range
            arm_out = excluded(exclusions, name, first, comment)
            for line in span(fields.get("S"), first):
                if not arm_out and not excluded(exclusions, name, line, comment):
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
    parser.add_argument("--build-exclusions", action="append", default=[], metavar="NAME=FILE",
                        help="exclusions that apply to the target of one build only")
    parser.add_argument("--config", required=True)
    parser.add_argument("--left-out", action="append", default=[], metavar="BUILD/RUN")
    parser.add_argument("--holes", metavar="FILE")
    parser.add_argument("--points", required=True, help="source of the cover points")
    parser.add_argument("--not-hit", required=True, help="document listing the points allowed to miss")
    args = parser.parse_args()

    moved = []
    faults = []
    exclusions = read_exclusions(args.exclusions, moved, faults)
    own_exclusions = {}
    for entry in args.build_exclusions:
        label, _, path = entry.partition("=")
        own_exclusions[label] = (path, read_exclusions(path, moved, faults))
    if faults:
        print(f"EXCLUSIONS STALE OR AMBIGUOUS: {len(faults)} rows cannot be placed on their code")
        for fault in faults:
            print(f"  {fault}")
        sys.exit(1)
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
    print(f"exclusions moved with their code: {len(moved)}")
    for note in moved:
        print(f"  {note}")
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
    refuted = []
    print(f"{'build':<12} {'lines':>20} {'branches':>20}")
    own_notes = []
    for target in args.target:
        label, _, paths = target.partition("=")
        points = [point for path in paths.split(",") for point in read_points(path)]
        build_lines, build_branches = count_points(points, [list(entry) for entry in exclusions])
        if label in own_exclusions:
            own_path, own = own_exclusions[label]
            all_lines, all_branches = build_lines, build_branches
            build_lines, build_branches = count_points(points, [list(entry) for entry in exclusions] + own)
            left_lines = set(all_lines) - set(build_lines)
            left_branches = set(all_branches) - set(build_branches)
            own_notes.append(f"exclusions of {label} only: {len(own)} ranges in {own_path},"
                             f" {len(left_lines)} lines and {len(left_branches)} branches left out")
            hit_lines = sum(count > 0 for count in all_lines.values())
            hit_branches = sum(count > 0 for count in all_branches.values())
            own_notes.append(f"  {label} without them: lines {hit_lines}/{len(all_lines)}"
                             f" {percent(hit_lines, len(all_lines)):.1f}%, branches {hit_branches}/{len(all_branches)}"
                             f" {percent(hit_branches, len(all_branches)):.1f}%")
            # a build exclusion claims that the build cannot reach its points, so a hit refutes it
            hit = sorted({f"{key[0]}:{key[1]}" for key in left_lines if all_lines[key]}
                         | {f"{key[0]}:{key[1]}" for key in left_branches if all_branches[key]})
            if hit:
                refuted.append(f"{label} hit at {', '.join(hit)}")
            for entry in own:
                lines_in = [key for key in left_lines if key[0] == entry[0] and entry[1] <= key[1] <= entry[2]]
                branches_in = [key for key in left_branches if key[0] == entry[0] and entry[1] <= key[1] <= entry[2]]
                own_notes.append(f"  {entry[0]}:{entry[1]}-{entry[2]} {len(lines_in)} lines,"
                                 f" {len(branches_in)} branches: {entry[3]}")
                if not lines_in and not branches_in:
                    own_notes.append("    matches no point")
        if args.holes:
            stem, dot, suffix = args.holes.rpartition(".")
            with open(f"{stem}-{label}.{suffix}" if dot else f"{args.holes}-{label}", "w", encoding="utf-8") as holes:
                for name, line in sorted(key for key, count in build_lines.items() if count == 0):
                    holes.write(f"line {name}:{line}\n")
                unhit = [key for key, count in build_branches.items() if count == 0]
                for name, line, _, comment in sorted(unhit, key=lambda key: (key[0], key[1], str(key[2]))):
                    holes.write(f"branch {name}:{line} {comment}\n")
        totals = [0, 0, 0, 0]
        for row in unit_table(build_lines, build_branches).values():
            totals = [a + b for a, b in zip(totals, row)]
        line_share = percent(totals[0], totals[1])
        branch_share = percent(totals[2], totals[3])
        print(f"{label:<12} {totals[0]:>6}/{totals[1]:<6} {line_share:5.1f}%"
              f" {totals[2]:>6}/{totals[3]:<6} {branch_share:5.1f}%")
        if line_share < TARGET or branch_share < TARGET:
            missed_builds.append(f"{label} lines {line_share:.1f}%, branches {branch_share:.1f}%")

    for note in own_notes:
        print(note)

    if refuted:
        print(f"BUILD EXCLUSIONS HIT in their own build: {'; '.join(refuted)}")
    if unlisted:
        print(f"COVER POINTS MISSED and not listed in {args.not_hit}: {', '.join(unlisted)}")
    if missed_builds:
        print(f"TARGET MISSED ({TARGET:.0f}% of lines and branches in each build): "
              + "; ".join(missed_builds))
    if unlisted or missed_builds or refuted:
        sys.exit(1)
    print(f"target met: every missed cover point listed, every build at {TARGET:.0f}% of lines and branches or more,"
          f" all builds together lines {line_total:.1f}%, branches {branch_total:.1f}%")

if __name__ == "__main__":
    main()
