#!/usr/bin/env python3
"""Line and branch coverage per RTL unit from a merged verilator_coverage file.

A source point (file, line, column, kind, arm) is counted once, and is hit when any
instance in any test build hit it, so a unit simulated in several testbenches is not
counted twice. Units are the folders under rtl/ (rtl/readout/<unit>/ for the readout
units); the package, interfaces and checkers are left out.
"""
import re
import sys
from collections import defaultdict

SKIP = {"chk", "pkg", "if"}


def unit_of(path):
    match = re.search(r"(?:^|/)rtl/(.+)$", path)
    if not match:
        return None
    parts = match.group(1).split("/")
    if parts[0] == "readout" and len(parts) > 2:
        parts = parts[1:]
    if len(parts) < 2 or parts[0] in SKIP:
        return None
    return parts[0]


def main():
    data, target = sys.argv[1], float(sys.argv[2])
    points = {}
    users = {}
    with open(data, encoding="latin-1") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            key, _, count = line.rstrip("\n").rpartition("' ")
            fields = dict(item.split("\x02", 1) for item in key[3:].split("\x01") if "\x02" in item)
            kind = fields.get("t")
            if fields.get("page", "").startswith("v_user"):
                point = ("user", fields.get("f"), fields.get("l"), fields.get("n"), fields.get("o"))
                users[point] = users.get(point, False) or int(count) > 0
                continue
            if kind not in ("line", "branch"):
                continue
            unit = unit_of(fields.get("f", ""))
            if unit is None:
                continue
            point = (unit, kind, fields["f"], fields.get("l"), fields.get("n"), fields.get("o"))
            points[point] = points.get(point, False) or int(count) > 0

    hit = defaultdict(int)
    total = defaultdict(int)
    for (unit, kind, *_), covered in points.items():
        total[unit, kind] += 1
        hit[unit, kind] += covered

    def percent(unit, kind):
        return 100.0 * hit[unit, kind] / total[unit, kind] if total[unit, kind] else 100.0

    units = sorted({unit for unit, _ in total})
    print(f"coverage per unit, target {target:g}% of lines and branches (each source point once)")
    print(f"  {'unit':<16} {'line':<22} {'branch':<22}")
    below = 0
    for unit in units:
        low = percent(unit, "line") < target or percent(unit, "branch") < target
        below += low
        cells = [f"{percent(unit, kind):5.1f}% ({hit[unit, kind]:5d}/{total[unit, kind]:5d})"
                 for kind in ("line", "branch")]
        print(f"  {unit:<16} {cells[0]:<22} {cells[1]:<22}{'  below target' if low else ''}")
    missed = sorted(point for point, covered in users.items() if not covered)
    print(f"user cover points hit: {len(users) - len(missed)} of {len(users)} (each source point once)")
    for _, path, line, _, name in missed:
        print(f"  not hit: {path}:{line} {name}")
    if not units:
        print("  no RTL coverage point found")
        return 1
    return 1 if below else 0


if __name__ == "__main__":
    sys.exit(main())
