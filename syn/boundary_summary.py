"""Collect the port paths of every unit that miss their budget."""
import sys
from pathlib import Path


def read_report(path, unit):
    if not path.exists():
        return None, [f"{unit}: no report"]
    misses, errors, ended = [], [], False
    for line in path.read_text().splitlines():
        if line == f"# end of {unit}":
            ended = True
        elif line.startswith("#"):
            continue
        else:
            fields = line.split()
            if len(fields) != 6 or fields[0] != unit or fields[1] not in ("listed", "unlisted", "split", "reset"):
                errors.append(f"{unit}: unparsed line: {line}")
            else:
                misses.append(fields)
    if not ended:
        errors.append(f"{unit}: report cut short")
    return misses, errors


def main():
    folder = Path(sys.argv[1])
    units = sys.argv[2:]
    errors, misses = [], []
    for unit in units:
        found, unit_errors = read_report(folder / f"{unit}.boundary", unit)
        errors += unit_errors
        misses += found or []
    splits = [miss for miss in misses if miss[1] == "split"]
    resets = [miss for miss in misses if miss[1] == "reset"]
    misses = [miss for miss in misses if miss[1] not in ("split", "reset")]
    print(f"{'unit':12} {'kind':9} {'slack':>6}  {'start':40} {'end':40} endpoints")
    for unit, kind, slack, start, end, count in misses:
        print(f"{unit:12} {kind:9} {slack:>6}  {start:40} {end:40} {count}")
    print(f"{'unit':12} {'split':24} {'slack':>6}  {'start':40} end")
    for unit, kind, slack, side, start, end in splits:
        print(f"{unit:12} {side:24} {slack:>6}  {start:40} {end}")
    # the release of rst_ni: every check met, on every reset pin it reaches
    print(f"{'unit':12} {'reset release':24} {'slack':>6}  reset pins timed")
    reset_misses = 0
    for unit, kind, slack, check, timed, reached in resets:
        print(f"{unit:12} {check:24} {slack:>6}  {timed} of {reached}")
        if (slack == "none" and check in ("recovery", "removal")) or timed != reached:
            reset_misses += 1
        elif slack != "none" and float(slack) < 0:
            reset_misses += 1
    for unit in units:
        if not any(reset[0] == unit for reset in resets):
            errors.append(f"{unit}: no reset release figures")
    unlisted = sum(1 for miss in misses if miss[1] == "unlisted")
    listed = len(misses) - unlisted
    print(f"boundary: {len(units)} units, {unlisted} unlisted and {listed} listed path groups over budget, "
          f"{reset_misses} reset release checks missed")
    for error in errors:
        print(f"boundary: {error}")
    return 1 if errors or misses or reset_misses else 0


if __name__ == "__main__":
    sys.exit(main())
