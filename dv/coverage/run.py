#!/usr/bin/env python3
"""Line and branch coverage of the RTL under the registered tests."""

import hashlib
import re
import subprocess
import sys
from pathlib import Path

TARGET = 90.0
RUN_TIMEOUT = 900
COMPILE_OPTIONS = [
    "--binary", "--timing", "--assert",
    "--coverage-line", "--coverage-user",
    "--x-initial", "unique", "--x-assign", "unique", "--x-initial-edge",
    "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-ENUMVALUE",
    "--build-jobs", "2",
]


def read_known_issues():
    known = set()
    path = Path("dv/known_issues.txt")
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                known.add(line.split(":", 1)[0].strip())
    return known


def read_tests(listings):
    tests = []
    for listing in listings:
        for number, line in enumerate(listing.read_text().splitlines(), 1):
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            if len(words) < 4:
                sys.exit(f"coverage: {listing}:{number}: expected name, file list, top and seed")
            tests.append({"name": words[0], "list": words[1], "top": words[2],
                          "seed": words[3], "plusargs": words[4:]})
    return tests


def list_sources(file_list, seen=None):
    # Expand nested file lists to see whether a test builds any RTL
    seen = seen if seen is not None else set()
    sources = []
    for line in Path(file_list).read_text().splitlines():
        words = line.split("//", 1)[0].split()
        if len(words) == 2 and words[0] in ("-f", "-F"):
            nested = words[1]
            if nested not in seen:
                seen.add(nested)
                sources += list_sources(nested, seen)
        elif len(words) == 1 and not words[0].startswith(("+", "-")):
            sources.append(words[0])
    return sources


def read_exclusions():
    exclusions = []
    path = Path("dv/coverage/exclusions.txt")
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        match = re.match(r"(\S+?)(?::(\d+)(?:-(\d+))?)?\s+(\S.*)$", line)
        if not match:
            sys.exit(f"coverage: exclusions.txt:{number}: expected PATH[:FIRST[-LAST]] and a reason")
        file_name, first, last, _ = match.groups()
        first = int(first) if first else 1
        last = int(last) if last else (first if match.group(2) else 10**9)
        exclusions.append((file_name, first, last))
    return exclusions


def point_location(key):
    fields = dict(re.findall(r"\x01([^\x02]+)\x02([^\x01']*)", key))
    return fields.get("f", ""), int(fields.get("l", "0"))


def summary(dat_file):
    result = subprocess.run(["verilator_coverage", "--report", "summary", str(dat_file)],
                            capture_output=True, text=True)
    figures = {}
    for kind in ("line", "branch"):
        match = re.search(rf"^\s*{kind}\s*:\s*([\d.]+)% \(\s*(\d+)/\s*(\d+)\)", result.stdout, re.M)
        if result.returncode != 0 or not match:
            sys.exit(f"coverage: no {kind} figure from verilator_coverage for {dat_file}")
        figures[kind] = (int(match.group(2)), int(match.group(3)))
    return figures


def percent(covered, total):
    return 100.0 * covered / total if total else 0.0


def main():
    build = Path(sys.argv[1] if len(sys.argv) > 1 else "build/coverage")
    listings = [Path(name) for name in sys.argv[2:]] or sorted(Path("dv/tests").glob("*.list"))
    build.mkdir(parents=True, exist_ok=True)
    known = read_known_issues()
    exclusions = read_exclusions()
    failures = []
    data_files = []

    # Build each testbench once and run its tests
    built = {}
    for test in read_tests(listings):
        sources = list_sources(test["list"])
        if not any(source.startswith("rtl/") and not source.endswith("_pkg.sv")
                   for source in sources):
            print(f"SKIP  {test['name']} (no RTL in {test['list']})", flush=True)
            continue
        key = hashlib.sha1(f"{test['list']} {test['top']}".encode()).hexdigest()[:10]
        obj_dir = build / f"obj_{test['top']}_{key}"
        if key not in built:
            print(f"build {test['top']} from {test['list']}", flush=True)
            with open(build / f"build_{test['top']}_{key}.log", "w") as log:
                status = subprocess.run(["verilator", *COMPILE_OPTIONS, "-f", test["list"],
                                         "--top-module", test["top"], "-Mdir", str(obj_dir),
                                         "-o", "sim"], stdout=log, stderr=subprocess.STDOUT)
            built[key] = status.returncode == 0
            if not built[key]:
                print(f"FAIL  {test['top']} does not build (log {log.name})", flush=True)
        if not built[key]:
            failures.append(test["name"])
            continue

        dat_file = build / f"{test['name']}.dat"
        plusargs = [word for word in test["plusargs"] if not word.startswith("+dut=")]
        # Start from zero state. From random state a reset that is low from time zero can leave
        # registers unreset until the first clock edge, which the reset checks report.
        command = [str(obj_dir / "sim"), f"+verilator+seed+{test['seed']}",
                   "+verilator+rand+reset+0", f"+verilator+coverage+file+{dat_file}", *plusargs]
        log_file = build / f"{test['name']}.log"
        try:
            with open(log_file, "w") as log:
                status = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                        timeout=RUN_TIMEOUT).returncode
        except subprocess.TimeoutExpired:
            status = "timeout"
        passed = status == 0 and "TEST PASSED" in log_file.read_text(errors="replace")
        if passed:
            print(f"PASS  {test['name']}", flush=True)
            data_files.append(dat_file)
        elif test["name"] in known:
            print(f"KNOWN {test['name']} (listed as a known issue, not counted)", flush=True)
        else:
            print(f"FAIL  {test['name']} ({status}, log {log_file})", flush=True)
            failures.append(test["name"])

    if not data_files:
        sys.exit("coverage: no test produced coverage")

    # Merge, then drop excluded points
    merged = build / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, data_files)], check=True)
    units = sorted(path.name for path in Path("rtl").iterdir() if path.is_dir())
    records = {unit: [] for unit in units}
    everything = []
    excluded = 0
    for line in merged.read_text(errors="surrogateescape").splitlines():
        if not line.startswith("C '"):
            continue
        file_name, line_number = point_location(line)
        if not file_name.startswith("rtl/"):
            continue
        if any(file_name == name and first <= line_number <= last
               for name, first, last in exclusions):
            excluded += 1
            continue
        unit = file_name.split("/")[1] if file_name.count("/") > 1 else ""
        if unit in records:
            records[unit].append(line)
        everything.append(line)

    # Report per unit and in total
    header = "# SystemC::Coverage-3\n"
    rows = []
    for unit in units + ["total"]:
        lines = everything if unit == "total" else records[unit]
        sources = list(Path("rtl", unit).glob("*.sv")) if unit != "total" else [None]
        if not lines:
            if sources:
                rows.append((unit, None, None))
            continue
        unit_file = build / f"unit_{unit}.dat"
        unit_file.write_text(header + "\n".join(lines) + "\n", errors="surrogateescape")
        figures = summary(unit_file)
        rows.append((unit, figures["line"], figures["branch"]))

    print(f"\n{excluded} points excluded by dv/coverage/exclusions.txt")
    print(f"{'unit':10} {'line':>18} {'branch':>18}")
    below = []
    for unit, line, branch in rows:
        if line is None:
            print(f"{unit:10} {'no figure':>18} {'no figure':>18}")
            below.append(unit)
            continue
        line_text = f"{percent(*line):5.1f}% ({line[0]}/{line[1]})"
        branch_text = f"{percent(*branch):5.1f}% ({branch[0]}/{branch[1]})"
        print(f"{unit:10} {line_text:>18} {branch_text:>18}")
        if percent(*line) < TARGET or percent(*branch) < TARGET:
            below.append(unit)

    if below:
        print(f"below the {TARGET:.0f}% target or without a figure: {' '.join(below)}")
    if failures:
        print(f"tests that failed or did not build: {' '.join(failures)}")
    print(f"{len(data_files)} passed, {len(failures)} failed")
    return 1 if below or failures else 0


if __name__ == "__main__":
    sys.exit(main())
