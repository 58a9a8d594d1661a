#!/usr/bin/env python3
import argparse
import re
import sys
from collections import defaultdict

HEADER = "# SystemC::Coverage-3"
POINT = re.compile(r"^C '(.*)' (\d+)$")


# Input that cannot give the figures ends the run with status 2, a missed
# target with status 1
class Unusable(Exception):
    pass


def parse_points(path):
    try:
        lines = open(path, encoding="utf-8", errors="strict").read().splitlines()
    except OSError as error:
        raise Unusable(f"cannot read {path}: {error}")
    if not lines or lines[0] != HEADER:
        raise Unusable(f"{path}: no coverage header")
    points = []
    for number, text in enumerate(lines[1:], start=2):
        match = POINT.match(text)
        if not match:
            raise Unusable(f"{path}:{number}: unparsed line: {text[:80]}")
        fields = {}
        for item in match.group(1).split("\x01"):
            if not item:
                continue
            if "\x02" not in item:
                raise Unusable(f"{path}:{number}: unparsed field: {item[:40]}")
            key, value = item.split("\x02", 1)
            fields[key] = value
        for key in ("f", "l", "page", "o"):
            if key not in fields:
                raise Unusable(f"{path}:{number}: point without {key}")
        points.append((fields, int(match.group(2))))
    if not points:
        raise Unusable(f"{path}: no coverage points")
    return points


def line_set(text, first):
    result = set()
    for part in (text or str(first)).split(","):
        if "-" in part:
            low, high = part.split("-", 1)
            result.update(range(int(low), int(high) + 1))
        elif part:
            result.add(int(part))
    return result


ROW = re.compile(r'^(\S+)\s+(\d+(?:-\d+)?)\s+(\S+)\s+"([^"]+)"(?:\s+"([^"]+)")?(?:\s+(.*))?$')


def parse_exclusions(path):
    """Rows of 'file first[-last] kinds "first text" ["last text"] reason', kinds a comma
    list of line and branch, the texts parts of the range's first and last lines."""
    rows = []
    moved = []
    for number, text in enumerate(open(path, encoding="utf-8").read().splitlines(), start=1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        where = f"{path}:{number}"
        match = ROW.match(text)
        if not match:
            raise Unusable(f"{where}: not a row of file, line range, kinds, quoted text and reason")
        name, span, kinds, first_text, last_text, reason = match.groups()
        if not reason or not reason.strip():
            raise Unusable(f"{where}: exclusion without a reason")
        kinds = set(kinds.split(","))
        if not kinds <= {"line", "branch"}:
            raise Unusable(f"{where}: bad kind {','.join(sorted(kinds))}")
        low, _, high = span.partition("-")
        low, high = int(low), int(high or low)
        if high < low:
            raise Unusable(f"{where}: bad line range {span}")
        if (high > low) != (last_text is not None):
            raise Unusable(f"{where}: a range of several lines gives the text of its first and last "
                           "lines, a single line one text")
        moved += check_text(where, name, low, high, first_text, last_text)
        rows.append({"file": name, "low": low, "high": high, "kinds": kinds, "reason": reason,
                     "where": where, "used": {kind: 0 for kind in kinds}})
    if moved:
        raise Unusable("\n".join(moved))
    return rows


# A range that an edit of its file has moved no longer holds its texts
def check_text(where, name, low, high, first_text, last_text):
    faults = []
    try:
        source = open(name, encoding="utf-8").read().splitlines()
    except OSError as error:
        raise Unusable(f"{where}: cannot read {name}: {error}")
    if high > len(source):
        raise Unusable(f"{where}: {name} has {len(source)} lines, fewer than {high}")
    for line, wanted in ((low, first_text), (high, last_text)):
        if wanted is not None and wanted not in source[line - 1]:
            faults.append(f"{where}: line {line} of {name} no longer holds \"{wanted}\"; "
                          f"it reads \"{source[line - 1].strip()}\"")
    return faults


def excluded(rows, kind, name, line):
    for row in rows:
        if kind in row["kinds"] and row["file"] == name and row["low"] <= line <= row["high"]:
            row["used"][kind] += 1
            return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--rtl", default="rtl/")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--covers", help="file of the plan's cover point names, checked when given")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--missed", help="file to receive every point not hit")
    args = parser.parse_args()

    try:
        points = parse_points(args.data)
        rows = parse_exclusions(args.exclusions)
        wanted = []
        if args.covers:
            wanted = [name.strip() for name in open(args.covers, encoding="utf-8").read().splitlines()
                      if name.strip() and not name.startswith("#")]
    except (Unusable, OSError) as error:
        for message in str(error).splitlines():
            print(f"coverage: error: {message}")
        return 2
    if args.covers and not wanted:
        print("coverage: error: no cover points listed")
        return 2

    # Counts are summed over instances, so a line or arm is covered when any
    # instance of its module reached it.
    block_count = defaultdict(int)
    block_lines = {}
    arm_count = defaultdict(int)
    user_count = defaultdict(int)
    for fields, count in points:
        page = fields["page"].split("/", 1)[0]
        name = fields["f"]
        key = (name, int(fields["l"]), fields.get("n", ""), fields["o"])
        if page == "v_user":
            user_count[fields["o"]] += count
        if not name.startswith(args.rtl):
            continue
        if page == "v_line":
            block_count[key] += count
            block_lines[key] = line_set(fields.get("S", ""), int(fields["l"]))
        elif page == "v_branch":
            arm_count[key] += count
        elif page != "v_user":
            print(f"coverage: error: unknown point type {fields['page']}")
            return 2
    if not block_count or not arm_count:
        print(f"coverage: error: no line or branch points under {args.rtl}")
        return 2

    # A line is covered when every block that contains it ran
    line_hit = {}
    for key, lines in block_lines.items():
        for line in lines:
            where = (key[0], line)
            line_hit[where] = line_hit.get(where, True) and block_count[key] > 0

    missed = []
    per_file = defaultdict(lambda: [0, 0, 0, 0])
    lines_total = lines_hit = lines_excluded = 0
    for (name, line), hit in sorted(line_hit.items()):
        if excluded(rows, "line", name, line):
            lines_excluded += 1
            continue
        lines_total += 1
        per_file[name][1] += 1
        if hit:
            lines_hit += 1
            per_file[name][0] += 1
        else:
            missed.append(f"line {name}:{line}")
    arms_total = arms_hit = arms_excluded = 0
    for key, count in sorted(arm_count.items()):
        name, line, column, comment = key
        if excluded(rows, "branch", name, line):
            arms_excluded += 1
            continue
        arms_total += 1
        per_file[name][3] += 1
        if count > 0:
            arms_hit += 1
            per_file[name][2] += 1
        else:
            missed.append(f"branch {name}:{line}:{column} {comment}")

    stale = [(row, kind) for row in rows for kind in sorted(row["kinds"]) if row["used"][kind] == 0]
    for row, kind in stale:
        print(f"coverage: error: {row['where']}: exclusion matches no {kind} point")
    if stale:
        return 2

    print(f"{'file':48} {'lines':>16} {'branches':>16}")
    def figure(hit, total):
        share = f"{percent(hit, total):5.1f}%" if total else "     -"
        return f"{hit:6}/{total:<5} {share}"

    for name, (lh, lt, bh, bt) in sorted(per_file.items()):
        print(f"{name:48} {figure(lh, lt)} {figure(bh, bt)}")

    line_percent = percent(lines_hit, lines_total)
    arm_percent = percent(arms_hit, arms_total)
    print(f"lines: {lines_hit} of {lines_total} hit, {line_percent:.1f}% "
          f"({lines_excluded} excluded, target {args.target:.0f}%)")
    print(f"branches: {arms_hit} of {arms_total} arms hit, {arm_percent:.1f}% "
          f"({arms_excluded} excluded, target {args.target:.0f}%)")

    covers_missed = []
    for name in wanted:
        if name not in user_count:
            print(f"coverage: error: cover point {name} is not in the coverage data")
            return 2
        print(f"cover {name}: {user_count[name]} hits")
        if user_count[name] == 0:
            covers_missed.append(name)
            missed.append(f"cover {name}")
    others = sorted(set(user_count) - set(wanted))
    if others:
        print("other cover points: " + ", ".join(f"{name} {user_count[name]}" for name in others))

    if args.missed:
        with open(args.missed, "w", encoding="utf-8") as out:
            out.write("\n".join(missed) + "\n")

    met = line_percent >= args.target and arm_percent >= args.target and not covers_missed
    print(f"coverage target {'met' if met else 'missed'}"
          + (f", cover points not hit: {', '.join(covers_missed)}" if covers_missed else ""))
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())
