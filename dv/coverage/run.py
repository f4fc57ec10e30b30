#!/usr/bin/env python3
"""Line and branch coverage of the RTL under the registered tests."""

import hashlib
import itertools
import os
import queue
import re
import shutil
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
OPTIONS = [
    "--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
    "--timescale", "1ns/1ps", "--x-initial", "unique", "--x-assign", "unique",
    "--x-initial-edge", "--output-split", "20000", "--output-split-cfuncs", "2000",
    "--unroll-count", "4", "--unroll-stmts", "64",
    "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-ENUMVALUE",
]
MAKE_FLAGS = os.environ.get("GJ_COV_MAKEFLAGS", "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1").split()
LONG_FUNCTION = 10000


def say(text):
    print(text, flush=True)


def run(command, log, timeout):
    # Stop the whole process group on a time-out, compilers included
    with open(log, "a") as out:
        process = subprocess.Popen(command, stdout=out, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, 9)
            process.wait()
            return "timeout"


def sources(file_list):
    # Expand nested file lists
    found = [file_list]
    for line in Path(file_list).read_text().splitlines():
        words = line.split("//", 1)[0].split()
        if len(words) == 2 and words[0] in ("-f", "-F"):
            found += sources(words[1])
        elif len(words) == 1 and not words[0].startswith(("+", "-")):
            found.append(words[0])
    return found


def read_tests(lists):
    tests = []
    for listing in lists:
        for number, line in enumerate(listing.read_text().splitlines(), 1):
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            if len(words) < 4:
                sys.exit(f"coverage: {listing}:{number}: expected name, file list, top and seed")
            defines = [word for word in words[4:] if word.startswith(("+define+", "+incdir+"))]
            plusargs = [word for word in words[4:]
                        if word not in defines and not word.startswith("+dut=")]
            tests.append({"name": words[0], "list": words[1], "top": words[2], "seed": words[3],
                          "defines": defines, "plusargs": plusargs, "passed": False})
    return tests


def read_exclusions():
    exclusions = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        match = re.match(r"(\S+?)(?::(\d+)(?:-(\d+))?)?\s+\S", line)
        if not match or not Path(match.group(1)).exists():
            sys.exit(f"coverage: {EXCLUSIONS}:{number}: expected an existing PATH[:FIRST[-LAST]] "
                     "and a reason")
        first = int(match.group(2) or 1)
        last = int(match.group(3) or (first if match.group(2) else 10**9))
        exclusions.append({"file": match.group(1), "first": first, "last": last,
                           "line": number, "hits": 0})
    return exclusions


def build_runtime(build):
    # Compile Verilator's runtime once, so that every build can take its objects
    folder = build / "runtime"
    folder.mkdir(parents=True, exist_ok=True)
    source = folder / "gj_runtime.sv"
    source.write_text("module gj_runtime;\n  initial $finish;\nendmodule\n")
    status = run(["verilator", *OPTIONS, "-MAKEFLAGS", " ".join(MAKE_FLAGS), str(source),
                  "--top-module", "gj_runtime", "-Mdir", str(folder), "-o", "sim"],
                 build / "runtime.log", BUILD_TIMEOUT)
    if status != 0:
        sys.exit(f"coverage: Verilator's runtime does not build, log {build / 'runtime.log'}")
    return sorted(folder.glob("verilated*.o"))


def longest_function(path):
    # Verilator starts and ends every function in the first column
    longest = start = 0
    with path.open(errors="replace") as text:
        for number, line in enumerate(text, 1):
            if line.startswith("}"):
                longest = max(longest, number - start)
            elif line[:1].isalpha() and line.rstrip().endswith("{"):
                start = number
    return longest


def split_classes(folder, top):
    # Leave the testbench classes and any very long function with the slow files, so that only
    # the design's evaluation is optimized. The optimizer takes minutes over one long function,
    # and the classes, which run little, cost three times as long as without it.
    lists = {}
    text = (folder / f"V{top}_classes.mk").read_text()
    for kind in ("FAST", "SLOW"):
        found = re.search(rf"^VM_CLASSES_{kind} \+= \\\n((?:  \S+ \\\n)*)", text, re.M)
        if not found:
            return []
        lists[kind] = found.group(1).replace("\\", " ").split()
    for name in list(lists["FAST"]):
        if "__Vclpkg" in name or longest_function(folder / f"{name}.cpp") > LONG_FUNCTION:
            lists["FAST"].remove(name)
            lists["SLOW"].append(name)
    return [f"VM_CLASSES_{kind}={' '.join(names)}" for kind, names in lists.items()]


def build_bench(bench, cover_options, runtime, jobs):
    # Reuse a build whose command and sources are unchanged
    folder, log = bench["dir"], bench["dir"].with_suffix(".log")
    verilate = ["verilator", *[option for option in OPTIONS if option != "--binary"],
                "--main", "--exe", *bench["defines"], *cover_options, "-f", bench["list"],
                "--top-module", bench["top"], "-Mdir", str(folder), "-o", "sim"]
    compile_command = ["make", "-C", str(folder), "-f", f"V{bench['top']}.mk", "-j", str(jobs),
                       *MAKE_FLAGS]
    # Include files are not in the lists, so every one of them counts
    digest = hashlib.sha1(" ".join(verilate + MAKE_FLAGS).encode())
    inputs = sources(bench["list"]) + sources(str(COVER_LIST)) * bool(cover_options)
    inputs += sorted(str(name) for folder in ("dv", "rtl")
                     for name in Path(folder).rglob("*.svh"))
    for name in inputs:
        digest.update(Path(name).read_bytes())
    stamp = folder / "stamp"
    if (folder / "sim").exists() and stamp.exists() and stamp.read_text() == digest.hexdigest():
        say(f"reuse {folder}")
        return True

    say(f"build {bench['top']} {' '.join(bench['defines'])}")
    start = time.time()
    log.unlink(missing_ok=True)
    stamp.unlink(missing_ok=True)
    status = run(verilate, log, BUILD_TIMEOUT)
    # Copy the runtime objects in after Verilator's makefile, so that make takes them as built
    for item in runtime if status == 0 else []:
        shutil.copy(item, folder / item.name)
    if status == 0:
        classes = split_classes(folder, bench["top"])
        if not classes:
            say(f"FAIL  {bench['top']}: no class lists in its makefile")
            return False
        status = run(compile_command + classes, log, BUILD_TIMEOUT)
    if status != 0:
        say(f"FAIL  {bench['top']} does not build ({status}, log {log})")
        return False
    stamp.write_text(digest.hexdigest())
    say(f"built {bench['top']} {' '.join(bench['defines'])} in {time.time() - start:.0f} s")
    return True


def run_test(test, build):
    data, log = build / f"{test['name']}.dat", build / f"{test['name']}.log"
    data.unlink(missing_ok=True)
    log.unlink(missing_ok=True)
    start = time.time()
    status = run([str(test["bench"]["dir"] / "sim"), f"+verilator+seed+{test['seed']}",
                  "+verilator+rand+reset+0", f"+verilator+coverage+file+{data}",
                  *test["plusargs"]], log, RUN_TIMEOUT)
    test["passed"] = (status == 0 and data.exists() and re.search(
        r"^TEST PASSED", log.read_text(errors="replace"), re.M) is not None)
    test["data"] = data
    return f"{'PASS ' if test['passed'] else 'FAIL '} {test['name']} ({time.time() - start:.0f} s)"


def figures(points):
    # Covered and total points of each kind
    result = {}
    for kind in ("line", "branch"):
        counts = [count for (point_kind, _), count in points.items() if point_kind == kind]
        result[kind] = (sum(1 for count in counts if count > 0), len(counts))
    return result


def unit_of(place):
    # The folder below rtl/, and top for the files directly in it
    parts = place[1][0].split("/")
    return parts[1] if len(parts) > 2 else "top"


def rtl_points(data, exclusions):
    # Key a point by its place in the source, so that every instance, parameter set and build
    # adds to one point
    points = {}
    for line in data.read_text(errors="surrogateescape").splitlines():
        if not line.startswith("C '"):
            continue
        match = re.match(r"C '(.*)' (\d+)$", line)
        if not match:
            sys.exit(f"coverage: unreadable line in {data}: {line[:80]}")
        fields = dict(re.findall(r"\x01([^\x02]+)\x02([^\x01']*)", match.group(1)))
        file_name, kind = fields.get("f", ""), fields.get("t")
        if not file_name.startswith("rtl/") or kind not in ("line", "branch"):
            continue
        number = int(fields.get("l", 0))
        excluded = [item for item in exclusions
                    if item["file"] == file_name and item["first"] <= number <= item["last"]]
        for item in excluded:
            item["hits"] += 1
        if excluded:
            continue
        place = (kind, (file_name, number, *sorted((name, value) for name, value in fields.items()
                                                   if name not in ("h", "page", "f", "l"))))
        points[place] = points.get(place, 0) + int(match.group(2))
    return points


def main():
    build = Path(sys.argv[1] if len(sys.argv) > 1 else "build/coverage").resolve()
    lists = [Path(name) for name in sys.argv[2:]] or sorted(Path("dv/tests").glob("*.list"))
    cores = len(os.sched_getaffinity(0))
    jobs = int(os.environ.get("GJ_TEST_JOBS", cores))
    for tool in ("verilator", "verilator_coverage", "make"):
        if not shutil.which(tool):
            sys.exit(f"coverage: {tool} not found on PATH")
    if not COVER_LIST.exists() or not COVER_CHECK.exists():
        sys.exit(f"coverage: {COVER_LIST} and {COVER_CHECK} are both needed")
    build.mkdir(parents=True, exist_ok=True)
    known = {line.split(":", 1)[0].strip() for line in Path("dv/known_issues.txt").read_text(
        ).splitlines() if line.strip() and not line.startswith("#")}
    exclusions = read_exclusions()
    tests = read_tests(lists)
    started = time.time()

    # Group the tests by build, the top-level testbench first because its tests run longest
    benches = {}
    for test in tests:
        key = f"{test['list']} {test['top']} {' '.join(test['defines'])}"
        folder = build / f"obj_{test['top']}_{hashlib.sha1(key.encode()).hexdigest()[:8]}"
        bench = benches.setdefault(key, {"list": test["list"], "top": test["top"],
                                         "defines": test["defines"], "tests": [], "dir": folder})
        bench["tests"].append(test)
        test["bench"] = bench
    order = sorted(benches.values(), key=lambda bench: -sum(
        Path(name).stat().st_size for name in sources(bench["list"])))
    say(f"coverage: {len(tests)} tests on {len(benches)} builds, {jobs} jobs")

    # Build the largest first and run each build's tests as soon as it is built. The tests of
    # the top-level testbench run longest, so they go ahead of the builds still waiting, and
    # those go ahead of the other tests.
    runtime = build_runtime(build)
    work = queue.PriorityQueue()
    order_count = itertools.count()

    def build_and_queue(bench, jobs_of_build):
        built = build_bench(bench, ["-f", str(COVER_LIST)], runtime, jobs_of_build)
        rank = 0 if bench in order[:2] else 2
        for test in bench["tests"] if built else []:
            work.put((rank, next(order_count), run_test, (test, build)))

    def worker():
        while True:
            _, _, action, arguments = work.get()
            try:
                result = action(*arguments) if action else None
                if result:
                    say(result)
            except Exception as error:
                say(f"FAIL  {error!r}")
                failures.append(repr(error))
            work.task_done()
            if action is None:
                return

    failures = []
    for index, bench in enumerate(order):
        work.put((1, next(order_count), build_and_queue,
                  (bench, max(2, jobs // 2) if index < 2 else 2)))
    threads = [threading.Thread(target=worker) for _ in range(jobs)]
    for thread in threads:
        thread.start()
    work.join()
    for _ in threads:
        work.put((3, next(order_count), None, ()))
    for thread in threads:
        thread.join()
    for test in tests:
        if not test["passed"] and test["name"] not in known:
            failures.append(f"test {test['name']} failed, log {build / test['name']}.log")
        elif not test["passed"]:
            say(f"KNOWN {test['name']} fails, listed in dv/known_issues.txt")
    passed = [str(test["data"]) for test in tests if test["passed"]]
    if not passed:
        sys.exit("coverage: no test produced coverage")
    say(f"coverage: builds and runs took {time.time() - started:.0f} s")

    # Merge, drop the excluded points and count
    merged = build / "merged.dat"
    merged.unlink(missing_ok=True)
    if run(["verilator_coverage", "--write", str(merged), *passed], build / "merge.log",
           RUN_TIMEOUT) != 0 or not merged.exists():
        sys.exit(f"coverage: the merge failed, log {build / 'merge.log'}")
    points = rtl_points(merged, exclusions)
    for item in exclusions:
        if item["hits"] == 0:
            failures.append(f"exclusion line {item['line']} ({item['file']}) matches no point")
    say(f"{sum(item['hits'] for item in exclusions)} points excluded by {EXCLUSIONS}")
    say(f"{'scope':10} {'line':>20} {'branch':>20}")
    for unit in sorted({unit_of(place) for place in points}) + ["total"]:
        chosen = {place: count for place, count in points.items()
                  if unit in ("total", unit_of(place))}
        cells = [f"{100.0 * hit / total if total else 0.0:5.1f}% ({hit}/{total})"
                 for hit, total in figures(chosen).values()]
        say(f"{unit:10} {cells[0]:>20} {cells[1]:>20}")
    for kind, (hit, total) in figures(points).items():
        if total == 0 or 100.0 * hit / total < TARGET:
            failures.append(f"{kind} coverage under the specification's {TARGET:.0f}%")

    # Annotate the holes and check the cover points
    subprocess.run(["verilator_coverage", "--annotate", str(build / "annotated"),
                    "--annotate-min", "1", str(merged)], capture_output=True)
    say(f"annotated sources in {build / 'annotated'}")
    if subprocess.run([sys.executable, str(COVER_CHECK), str(merged)]).returncode != 0:
        failures.append("a cover point is unhit or unreadable")

    for failure in failures:
        say(f"FAIL  {failure}")
    say(f"coverage: {len(passed)} of {len(tests)} tests passed, {len(failures)} failures, "
        f"{time.time() - started:.0f} s")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
