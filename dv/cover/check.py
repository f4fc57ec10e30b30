#!/usr/bin/env python3
"""Cover points of the test plan against Verilator coverage data."""

import re
import sys
from pathlib import Path

COVER_DIR = Path(__file__).resolve().parent
LIST_FILE = COVER_DIR / "cover.f"


def declared_points():
    # Read the cover properties and covergroups of every file in the list
    properties = {}
    groups = {}
    root = COVER_DIR.parent.parent
    for line in LIST_FILE.read_text().splitlines():
        name = line.split("//", 1)[0].strip()
        if not name.startswith("dv/cover/"):
            continue
        text = (root / name).read_text()
        module = None
        for number, source in enumerate(text.splitlines(), 1):
            match = re.match(r"\s*module\s+(\w+)", source)
            if match:
                module = match.group(1)
            match = re.match(r"\s*(\w+)\s*:\s*cover\s+property\b", source)
            if match:
                properties[(module, match.group(1))] = f"{name}:{number}"
            match = re.match(r"\s*covergroup\s+(\w+)", source)
            if match:
                groups[match.group(1)] = f"{name}:{number}"
    if not properties and not groups:
        sys.exit(f"cover: no cover points declared in the files of {LIST_FILE}")
    return properties, groups


def page_name(fields):
    # Verilator appends a suffix such as __Cz1 to parameterized module names
    return re.sub(r"__.*$", "", fields.get("page", "").split("/", 1)[-1])


def cover_scope(path):
    # Name a property by its path from the bound cover instance, so that the copies of one
    # point in every thread and testbench add up, while each generated point keeps its own
    names = path.split(".")[:-1]
    for index, name in enumerate(names):
        if name.startswith("u_cover_"):
            return ".".join(names[index:])
    return ""


def read_data(paths):
    # Sum the counts of every point over instances and files
    counts = {}
    for path in paths:
        try:
            lines = Path(path).read_text(errors="replace").splitlines()
        except OSError as error:
            sys.exit(f"cover: cannot read {path}: {error}")
        if not lines or not lines[0].startswith("# SystemC::Coverage"):
            sys.exit(f"cover: {path} is not a Verilator coverage data file")
        for number, line in enumerate(lines[1:], 2):
            if not line.strip():
                continue
            match = re.match(r"C '(.*)' (\d+)$", line)
            if not match:
                sys.exit(f"cover: {path}:{number}: unreadable line")
            fields = dict(re.findall(r"\x01([^\x02]+)\x02([^\x01]*)", match.group(1)))
            kind = fields.get("t")
            if kind == "user":
                key = ("property", page_name(fields), fields.get("o", ""),
                       cover_scope(fields.get("h", "")))
            elif kind == "covergroup":
                key = ("bin", page_name(fields), fields.get("h", ""))
            else:
                continue
            counts[key] = counts.get(key, 0) + int(match.group(2))
    return counts


def main():
    if len(sys.argv) < 2:
        sys.exit("usage: check.py COVERAGE_DAT [...]")
    properties, groups = declared_points()
    counts = read_data(sys.argv[1:])

    unhit = []
    total = 0
    for (module, label), where in sorted(properties.items(), key=lambda item: item[1]):
        scopes = {key[3]: count for key, count in counts.items()
                  if key[:3] == ("property", module, label)}
        if not scopes:
            total += 1
            unhit.append(f"{module}.{label} ({where}): not in the coverage data")
            continue
        if len(scopes) > 1:
            print(f"cover points: {module}.{label} ({where}) is generated {len(scopes)} times")
        for scope, count in sorted(scopes.items()):
            total += 1
            name = f"{scope}.{label}" if len(scopes) > 1 else f"{module}.{label}"
            if count == 0:
                unhit.append(f"{name} ({where}): not hit")
    for group, where in sorted(groups.items(), key=lambda item: item[1]):
        bins = {key[2]: count for key, count in counts.items() if key[:2] == ("bin", group)}
        if not bins:
            total += 1
            unhit.append(f"{group} ({where}): covergroup not in the coverage data")
            continue
        for name, count in sorted(bins.items()):
            total += 1
            if count == 0:
                unhit.append(f"{name} ({where}): not hit")

    for line in unhit:
        print(f"UNHIT {line}")
    print(f"cover points: {total - len(unhit)} of {total} hit")
    return 1 if unhit else 0


if __name__ == "__main__":
    sys.exit(main())
