#!/usr/bin/env python3
"""Line and branch coverage of the RTL under the registered tests."""

import hashlib
import itertools
import os
import queue
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

TARGET = 90.0
RUN_TIMEOUT = 600
BUILD_TIMEOUT = 1800
COVER_LIST = Path("dv/cover/cover.f")
COVER_CHECK = Path("dv/cover/check.py")
EXCLUSIONS = Path("dv/coverage/exclusions.txt")
COMPILE_OPTIONS = [
    "--binary", "--timing", "--assert",
    "--coverage-line", "--coverage-user",
    "--timescale", "1ns/1ps",
    "--x-initial", "unique", "--x-assign", "unique", "--x-initial-edge",
    "--output-split", "20000", "--output-split-cfuncs", "2000",
    "--unroll-count", "4", "--unroll-stmts", "64",
    "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-ENUMVALUE",
]
# Build the generated code without optimization, which takes seconds where -Os takes many minutes
MAKE_FLAGS = os.environ.get("GJ_COV_MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1")

print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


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
            defines = [word for word in words[4:] if word.startswith(("+define+", "+incdir+"))]
            plusargs = [word for word in words[4:]
                        if word not in defines and not word.startswith("+dut=")]
            tests.append({"name": words[0], "list": words[1], "top": words[2],
                          "seed": words[3], "defines": defines, "plusargs": plusargs})
    return tests


def list_sources(file_list, seen=None):
    # Expand nested file lists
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


def is_small(bench):
    return ("+define+GJ_SMALL" in bench["defines"] or bench["top"].endswith("_small")
            or "small" in Path(bench["list"]).stem
            or any("+define+GJ_SMALL" in line for line in Path(bench["list"]).read_text().split()))


def read_exclusions():
    exclusions = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        match = re.match(r"(\S+?)(?::(\d+)(?:-(\d+))?)?\s+(\S.*)$", line)
        if not match:
            sys.exit(f"coverage: {EXCLUSIONS}:{number}: expected PATH[:FIRST[-LAST]] and a reason")
        file_name, first, last, _ = match.groups()
        if not Path(file_name).exists():
            sys.exit(f"coverage: {EXCLUSIONS}:{number}: no file {file_name}")
        first = int(first) if first else 1
        last = int(last) if last else (first if match.group(2) else 10**9)
        exclusions.append([file_name, first, last, number, 0])
    return exclusions


def point_fields(key):
    return dict(re.findall(r"\x01([^\x02]+)\x02([^\x01']*)", key))


def source_key(key, fields):
    # Key a point by its place in the source, so that every instance and parameter set of a
    # module adds to one point
    module = fields.get("page", "").split("/", 1)[-1].split("__", 1)[0]
    page = fields.get("page", "").split("/", 1)[0] + "/" + module
    key = re.sub(r"\x01h\x02[^\x01']*", "\x01h\x02" + module, key)
    return re.sub(r"\x01page\x02[^\x01']*", "\x01page\x02" + page, key)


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


def run_logged(command, log_file, timeout, mode="w"):
    # Run in a session of its own, so that a time-out ends the compilers below it as well
    with open(log_file, mode) as log:
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timeout"


def build_runtime(build):
    # Compile Verilator's runtime library once. Every build uses the same options, so its
    # objects are the same in each, and a build that finds them newer than their sources
    # skips about half a minute of compiling.
    folder = build / "runtime"
    source = folder / "gj_runtime.sv"
    folder.mkdir(parents=True, exist_ok=True)
    source.write_text("module gj_runtime;\n  initial $finish;\nendmodule\n")
    command = ["verilator", *COMPILE_OPTIONS, "--build-jobs", "2", "-MAKEFLAGS", MAKE_FLAGS,
               str(source), "--top-module", "gj_runtime", "-Mdir", str(folder), "-o", "sim"]
    record = folder / "command.txt"
    objects = sorted(folder.glob("verilated*.o"))
    if objects and record.exists() and record.read_text() == " ".join(command):
        say(f"reuse the runtime library from {folder}")
        return objects
    say("build the runtime library")
    start = time.time()
    record.unlink(missing_ok=True)
    status = run_logged(command, build / "build_runtime.log", BUILD_TIMEOUT)
    objects = sorted(folder.glob("verilated*.o"))
    if status != 0 or not objects:
        say(f"note: no shared runtime library ({status}), every build compiles its own")
        return []
    record.write_text(" ".join(command))
    say(f"built the runtime library in {time.time() - start:.0f} s")
    return objects


def largest_first(bench):
    # Name the objects of a split build as goals, largest source first, so that the longest
    # compile starts at once and the rest fill the other jobs around it
    classes = bench["dir"] / f"V{bench['top']}_classes.mk"
    text = classes.read_text() if classes.exists() else ""
    if not re.search(r"^VM_PARALLEL_BUILDS = 1", text, re.M):
        return []
    names = []
    for block in re.findall(r"^VM_(?:CLASSES|SUPPORT)_(?:FAST|SLOW) \+= \\\n((?:  \S+ \\\n)*)",
                            text, re.M):
        names += re.findall(r"^  (\S+) \\$", block, re.M)
    sources = [bench["dir"] / f"{name}.cpp" for name in names]
    sources = sorted((source for source in sources if source.exists()),
                     key=lambda source: -source.stat().st_size)
    return [f"{source.stem}.o" for source in sources] + ["sim"] if sources else []


def build_bench(bench, cover_options, runtime, compile_jobs):
    # Verilate and compile in two steps, so that the shared runtime objects can be put in
    # between, newer than the makefile that Verilator writes
    options = ["--main", "--exe"] + [option for option in COMPILE_OPTIONS if option != "--binary"]
    verilate = ["verilator", *options, *bench["defines"], *cover_options, "-f", bench["list"],
                "--top-module", bench["top"], "-Mdir", str(bench["dir"]), "-o", "sim"]

    def make_command(jobs):
        return ["make", "-C", str(bench["dir"]), "-f", f"V{bench['top']}.mk", "-j", str(jobs),
                *MAKE_FLAGS.split()]

    compile_command = make_command(compile_jobs)
    command = verilate + ["&&"] + compile_command
    # Reuse a build whose command and sources have not changed since
    binary = bench["dir"] / "sim"
    record = bench["dir"] / "command.txt"
    lists = {bench["list"], *cover_options[1:]}
    inputs = [source for name in sorted(lists) for source in list_sources(name, lists)]
    inputs += sorted(lists)
    if (binary.exists() and record.exists() and record.read_text() == " ".join(command)
            and all(Path(name).stat().st_mtime < binary.stat().st_mtime for name in inputs)):
        bench["built"] = True
        say(f"reuse {bench['top']} from {bench['dir']}")
        return
    say(f"build {bench['top']} from {bench['list']} {' '.join(bench['defines'])}".rstrip())
    start = time.time()
    record.unlink(missing_ok=True)
    status = run_logged(verilate, bench["log"], BUILD_TIMEOUT)
    bench["verilate_seconds"] = time.time() - start
    if status == 0:
        for item in runtime:
            for shared in (item, item.with_suffix(".d")):
                if shared.exists():
                    shutil.copy(shared, bench["dir"] / shared.name)
        status = run_logged(compile_command + largest_first(bench), bench["log"],
                            BUILD_TIMEOUT, "a")

        # Compile once more on one job when the compiler was killed, as the out-of-memory
        # killer does on a busy machine. The objects already made are kept.
        if status != 0 and "Killed signal terminated program" in bench["log"].read_text(
                errors="replace"):
            say(f"note: the compiler of {bench['top']} was killed, compiling again on one job")
            status = run_logged(make_command(1), bench["log"], BUILD_TIMEOUT, "a")
    bench["built"] = status == 0
    seconds = time.time() - start
    bench["compile_seconds"] = seconds - bench["verilate_seconds"]
    if bench["built"]:
        record.write_text(" ".join(command))
        say(f"built {bench['top']} in {seconds:.0f} s ({bench['verilate_seconds']:.0f} s "
            f"Verilator, {bench['compile_seconds']:.0f} s C++ with {compile_jobs} jobs)")
    else:
        say(f"FAIL  {bench['top']} does not build ({status}, log {bench['log']})")


def run_test(test, bench, build):
    dat_file = build / f"{test['name']}.dat"
    log_file = build / f"{test['name']}.log"
    dat_file.unlink(missing_ok=True)
    command = [str(bench["dir"] / "sim"), f"+verilator+seed+{test['seed']}",
               "+verilator+rand+reset+0", f"+verilator+coverage+file+{dat_file}",
               *test["plusargs"]]
    start = time.time()
    status = run_logged(command, log_file, RUN_TIMEOUT)
    text = log_file.read_text(errors="replace")
    test["passed"] = (status == 0 and re.search(r"^TEST PASSED", text, re.M) is not None
                      and dat_file.exists())
    test["seconds"] = time.time() - start
    test["status"] = status
    test["dat"] = dat_file
    test["log_file"] = log_file


def report_times(benches, tests, path):
    # Print and keep where the time went, per build and per test, slowest first
    lines = [f"{'build':44} {'verilate':>9} {'compile':>8} {'tests':>6} {'test s':>7} {'longest':>8}"]
    for bench in sorted(benches, key=lambda item: -item.get("verilate_seconds", 0)
                        - item.get("compile_seconds", 0)):
        ran = [test.get("seconds", 0) for test in bench["tests"]]
        name = f"{bench['top']} {' '.join(bench['defines'])}".strip()
        lines.append(f"{name:44} {bench.get('verilate_seconds', 0):9.0f} "
                     f"{bench.get('compile_seconds', 0):8.0f} {len(ran):6} {sum(ran):7.0f} "
                     f"{max(ran, default=0):8.0f}")
    lines.append("")
    lines.append(f"{'test':44} {'seconds':>9}")
    for test in sorted(tests, key=lambda item: -item.get("seconds", 0)):
        lines.append(f"{test['name']:44} {test.get('seconds', 0):9.0f}")
    build_total = sum(bench.get("verilate_seconds", 0) + bench.get("compile_seconds", 0)
                      for bench in benches)
    test_total = sum(test.get("seconds", 0) for test in tests)
    lines.append("")
    lines.append(f"builds {build_total:.0f} s, tests {test_total:.0f} s, summed over jobs")
    path.write_text("\n".join(lines) + "\n")
    shown = min(len(benches), 10) + 1
    for line in lines[:shown] + lines[len(benches) + 2:len(benches) + 3 + min(len(tests), 10)]:
        say(line)
    say(lines[-1])
    say(f"every build and test time in {path}")


def report_points(lines, build, name):
    dat_file = build / f"{name}.dat"
    dat_file.write_text("# SystemC::Coverage-3\n" + "\n".join(lines) + "\n",
                        errors="surrogateescape")
    return summary(dat_file)


def main():
    build = Path(sys.argv[1] if len(sys.argv) > 1 else "build/coverage")
    listings = [Path(name) for name in sys.argv[2:]] or sorted(Path("dv/tests").glob("*.list"))
    partial = len(sys.argv) > 2
    jobs = int(os.environ.get("GJ_TEST_JOBS", max(1, (os.cpu_count() or 2) - 1)))
    build.mkdir(parents=True, exist_ok=True)
    known = read_known_issues()
    exclusions = read_exclusions()
    tests = read_tests(listings)
    started = time.time()

    # Compile the cover points into every build once their file list is present
    cover_options = []
    if COVER_LIST.exists():
        if not COVER_CHECK.exists():
            sys.exit(f"coverage: {COVER_LIST} is present but its checker {COVER_CHECK} is not")
        cover_options = ["-f", str(COVER_LIST)]
        say(f"cover points: compiled from {COVER_LIST} into every build")
    elif Path("dv/cover").exists():
        sys.exit(f"coverage: dv/cover exists but {COVER_LIST} does not")
    else:
        say(f"cover points: not yet present ({COVER_LIST} missing), none are checked")

    # Group the tests by testbench build
    benches = {}
    for test in tests:
        sources = list_sources(test["list"])
        test["has_rtl"] = any(source.startswith("rtl/") and not source.endswith("_pkg.sv")
                              for source in sources)
        text = f"{test['list']} {test['top']} {' '.join(test['defines'])}"
        key = hashlib.sha1(text.encode()).hexdigest()[:10]
        if key not in benches:
            benches[key] = {"list": test["list"], "top": test["top"],
                            "defines": test["defines"], "tests": [],
                            "dir": build / f"obj_{test['top']}_{key}",
                            "log": build / f"build_{test['top']}_{key}.log"}
            benches[key]["small"] = is_small(benches[key])
        benches[key]["tests"].append(test)
        test["bench"] = key
    say(f"coverage: {len(tests)} tests on {len(benches)} testbench builds, {jobs} jobs")

    # Build each testbench once, largest first, then run its tests from the one binary
    order = sorted(benches.values(), key=lambda bench: -sum(
        Path(source).stat().st_size for source in list_sources(bench["list"])))
    # Tests go ahead of builds, so that the binaries already built are used while others build
    work = queue.PriorityQueue()
    count = itertools.count()
    errors = []

    def run_and_say(test, bench):
        run_test(test, bench, build)
        verdict = "PASS " if test["passed"] else "FAIL "
        if not test["passed"] and test["name"] in known:
            verdict = "KNOWN"
        say(f"{verdict} {test['name']} ({test['seconds']:.0f} s)"
            + ("" if test["passed"] else f" status {test['status']}, log {test['log_file']}"))

    def build_and_queue(bench):
        # The two largest builds start together and hold the longest compiles, so they get
        # half the jobs each, and every other build two
        compile_jobs = max(2, jobs // 2) if order.index(bench) < 2 else 2
        build_bench(bench, cover_options, runtime, compile_jobs)
        if bench["built"]:
            for test in bench["tests"]:
                work.put((0, next(count), run_and_say, (test, bench)))

    def worker():
        while True:
            _, _, action, arguments = work.get()
            try:
                if action is not None:
                    action(*arguments)
            except Exception as error:
                errors.append(error)
            finally:
                work.task_done()
            if action is None:
                return

    runtime = build_runtime(build)
    for bench in order:
        work.put((1, next(count), build_and_queue, (bench,)))
    workers = [threading.Thread(target=worker) for _ in range(jobs)]
    for thread in workers:
        thread.start()
    work.join()
    for _ in workers:
        work.put((2, next(count), None, ()))
    for thread in workers:
        thread.join()
    if errors:
        raise errors[0]
    say(f"coverage: builds and runs took {time.time() - started:.0f} s")
    report_times(order, tests, build / "times.txt")

    # Sort the verdicts
    failures = []
    data_files = {"large": [], "small": []}
    for test in tests:
        bench = benches[test["bench"]]
        if test.get("passed"):
            data_files["small" if bench["small"] else "large"].append(test["dat"])
        elif test["name"] in known:
            continue
        else:
            failures.append(test["name"])
    every_file = data_files["large"] + data_files["small"]
    if not every_file:
        sys.exit("coverage: no test produced coverage")

    # Merge per build and in all, keyed by source place, then drop excluded points
    units = sorted(path.name for path in Path("rtl").iterdir() if path.is_dir())
    merged = {}
    for build_name, files in data_files.items():
        target = build / f"merged_{build_name}.dat"
        if files:
            subprocess.run(["verilator_coverage", "--write", str(target), *map(str, files)],
                           check=True)
            merged[build_name] = target
    merged_all = build / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged_all), *map(str, every_file)],
                   check=True)

    def rtl_points(dat_file, count_exclusions):
        points = {}
        for line in dat_file.read_text(errors="surrogateescape").splitlines():
            match = re.match(r"C '(.*)' (\d+)$", line)
            if not line.startswith("C '"):
                continue
            if not match:
                sys.exit(f"coverage: unreadable line in {dat_file}")
            fields = point_fields(match.group(1))
            file_name = fields.get("f", "")
            if not file_name.startswith("rtl/") or fields.get("t") not in ("line", "branch"):
                continue
            number = int(fields.get("l", "0"))
            excluded = False
            for exclusion in exclusions:
                if exclusion[0] == file_name and exclusion[1] <= number <= exclusion[2]:
                    excluded = True
                    if count_exclusions:
                        exclusion[4] += 1
            if excluded:
                continue
            key = source_key(match.group(1), fields)
            points[key] = points.get(key, 0) + int(match.group(2))
        return points

    # Fail a stale exclusion only when every list ran
    everything = rtl_points(merged_all, True)
    for exclusion in exclusions:
        if exclusion[4] == 0:
            note = f"exclusion line {exclusion[3]} ({exclusion[0]}) matches no point"
            if partial:
                say(f"note: {note}")
            else:
                failures.append(note)

    def point_lines(points, unit=None):
        lines = []
        for key, count in points.items():
            file_name = point_fields(key).get("f", "")
            if unit is None or file_name.split("/")[1] == unit or (
                    unit == "top" and file_name.count("/") == 1):
                lines.append(f"C '{key}' {count}")
        return lines

    # Report per unit, per build and in all
    rows = []
    for unit in units + ["top"]:
        lines = point_lines(everything, unit)
        if not lines:
            # A unit of instances and assignments alone gives Verilator nothing to count
            sources = Path("rtl").glob("*.sv") if unit == "top" else Path("rtl", unit).rglob("*.sv")
            if not any(re.search(r"\balways", source.read_text()) for source in sources):
                rows.append((unit, "none", "none"))
                continue
            rows.append((unit, "absent" if partial else None, None))
            continue
        figures = report_points(lines, build, f"unit_{unit}")
        rows.append((unit, figures["line"], figures["branch"]))
    for build_name, target in merged.items():
        figures = report_points(point_lines(rtl_points(target, False)), build,
                                f"build_{build_name}")
        rows.append((f"{build_name} build", figures["line"], figures["branch"]))
    rtl_file = build / "rtl.dat"
    figures = report_points(point_lines(everything), build, "rtl")
    rows.append(("total", figures["line"], figures["branch"]))
    subprocess.run(["verilator_coverage", "--annotate", str(build / "annotated"),
                    "--annotate-min", "1", str(rtl_file)], capture_output=True)

    excluded = sum(exclusion[4] for exclusion in exclusions)
    say(f"\n{excluded} points excluded by {EXCLUSIONS}")
    say(f"{'scope':12} {'line':>20} {'branch':>20}")
    below = []
    for scope, line, branch in rows:
        if line is None:
            say(f"{scope:12} {'no figure':>20} {'no figure':>20}")
            below.append(scope)
            continue
        if line == "none":
            say(f"{scope:12} {'no procedural code':>41}")
            continue
        if line == "absent":
            say(f"{scope:12} {'not in these lists':>41}")
            continue
        line_text = f"{percent(*line):5.1f}% ({line[0]}/{line[1]})"
        branch_text = f"{percent(*branch):5.1f}% ({branch[0]}/{branch[1]})"
        say(f"{scope:12} {line_text:>20} {branch_text:>20}")
    line, branch = rows[-1][1], rows[-1][2]
    if percent(*line) < TARGET or percent(*branch) < TARGET:
        below.append("total")
    say(f"annotated sources in {build / 'annotated'}")

    # Check the cover points against the merged data
    cover_failed = False
    if cover_options:
        say(f"cover points: {COVER_CHECK} {merged_all}")
        cover_failed = subprocess.run([sys.executable, str(COVER_CHECK),
                                       str(merged_all)]).returncode != 0
        # Most points lie outside the testbenches of a partial run, so only a full run fails
        if partial and cover_failed:
            say("note: cover points are checked in a full run only")
            cover_failed = False

    if below:
        say(f"below the {TARGET:.0f}% target or without a figure: {' '.join(below)}")
    if failures:
        say(f"failures: {', '.join(failures)}")
    if cover_failed:
        say("cover points: at least one is unhit or unreadable")
    passed = sum(1 for test in tests if test.get("passed"))
    known_failed = sum(1 for test in tests if not test.get("passed") and test["name"] in known)
    failed = sum(1 for test in tests if not test.get("passed") and test["name"] not in known)
    say(f"coverage: {time.time() - started:.0f} s in all, {known_failed} known issues failed")
    say(f"coverage: {passed} passed, {failed} failed")
    return 1 if below or failures or cover_failed else 0


if __name__ == "__main__":
    sys.exit(main())
