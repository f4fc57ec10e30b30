#!/usr/bin/env python3
"""Failure paths of the coverage run, each planted in a copy of the tree."""

import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

LIST_LINES = [
    "common_fifo    dv/unit/common/tb_gj_fifo.f    tb_gj_fifo    1",
    "common_rr_arb  dv/unit/common/tb_gj_rr_arb.f  tb_gj_rr_arb  1",
]
HOST_LINE = "host_directed  dv/unit/host/tb_host.f  tb_gj_host_large  21 +test=directed +dut=tb.dut"
PLANTED_POINT = ("  planted_unhit: cover property (@(posedge clk_i) rst_ni && !rst_ni);\n"
                 "\nendmodule\n")


def say(text):
    print(text, flush=True)


def copy_tree(target):
    # Copy the tracked files, so that a plant never reaches the working tree
    if target.exists():
        shutil.rmtree(target)
    names = subprocess.run(["git", "ls-files"], capture_output=True, text=True,
                           check=True).stdout.splitlines()
    for name in names:
        if Path(name).is_file():
            (target / name).parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(name, target / name)


def replace_once(path, old, new):
    text = path.read_text()
    if text.count(old) != 1:
        sys.exit(f"selftest: cannot plant into {path}, '{old.strip()}' is not there exactly once")
    path.write_text(text.replace(old, new))


def run_copy(copy, lines):
    listing = copy / "dv/tests/selftest.list"
    listing.write_text("\n".join(lines) + "\n")
    command = [sys.executable, "dv/coverage/run.py", "build", "dv/tests/selftest.list"]
    result = subprocess.run(command, cwd=copy, capture_output=True, text=True)
    (copy / "run.log").write_text(result.stdout + result.stderr)
    return result.returncode, result.stdout + result.stderr


def main():
    root = Path(sys.argv[1] if len(sys.argv) > 1 else "build/coverage_selftest").resolve()
    full_data = Path(sys.argv[2]).resolve() if len(sys.argv) > 2 else None
    results = []

    def expect(name, status, output, want_status, patterns):
        missing = [pattern for pattern in patterns if not re.search(pattern, output, re.M)]
        good = want_status in (None, status) and not missing
        results.append(good)
        detail = f"exit {status}" + ("" if want_status is None else f", expected {want_status}")
        if missing:
            detail += f", missing {missing}"
        say(f"{'PASS' if good else 'FAIL'}  {name} ({detail})")

    # Unchanged copy, which must pass
    copy = root / "unchanged"
    say(f"selftest: unchanged copy in {copy}")
    copy_tree(copy)
    status, output = run_copy(copy, LIST_LINES)
    expect("unchanged copy passes", status, output, 0, [r"^coverage: 2 passed, 0 failed$"])

    # Raise the line and branch target above what any run can reach
    copy = root / "threshold"
    say(f"selftest: raised target in {copy}")
    copy_tree(copy)
    replace_once(copy / "dv/coverage/run.py", "TARGET = 90.0\n", "TARGET = 100.1\n")
    status, output = run_copy(copy, LIST_LINES)
    expect("raised target fails", status, output, 1, [r"^below the 100% target"])

    # Stop one testbench with an error
    copy = root / "failing"
    say(f"selftest: failing test in {copy}")
    copy_tree(copy)
    replace_once(copy / "dv/unit/common/tb_gj_rr_arb.sv", "\nendmodule\n",
                 "\n  initial #5 $error(\"planted failure\");\n\nendmodule\n")
    status, output = run_copy(copy, LIST_LINES)
    expect("failing test fails", status, output, 1,
           [r"^FAIL  common_rr_arb", r"^failures: common_rr_arb$"])

    # The same failure, listed as a known issue
    (copy / "dv/known_issues.txt").write_text("common_rr_arb: planted failure\n")
    status, output = run_copy(copy, LIST_LINES)
    expect("known failing test passes", status, output, 0,
           [r"^KNOWN common_rr_arb", r"^coverage: 1 passed, 0 failed$"])

    # A cover point that no test can hit, compiled into the host testbench. A partial run leaves
    # the cover check to a full run, so the checker is called again on the data, together with
    # that of a full run when one is given.
    copy = root / "unhit"
    say(f"selftest: unhit cover point in {copy}")
    copy_tree(copy)
    replace_once(copy / "dv/cover/gj_cover_host.sv", "\nendmodule\n", "\n" + PLANTED_POINT)
    status, output = run_copy(copy, [HOST_LINE])
    expect("planted point is compiled and reported unhit", status, output, None,
           [r"^UNHIT gj_cover_host\.planted_unhit \(.*\): not hit$"])
    data = [str(copy / "build/merged.dat")]
    if full_data:
        data.insert(0, str(full_data))
    check = subprocess.run([sys.executable, "dv/cover/check.py", *data], cwd=copy,
                           capture_output=True, text=True)
    unhit = [line for line in check.stdout.splitlines() if line.startswith("UNHIT")]
    say("\n".join(unhit[:5]))
    patterns = [r"^UNHIT gj_cover_host\.planted_unhit"]
    if full_data:
        say(f"selftest: with the data of {full_data}, {len(unhit)} point unhit")
        patterns.append(r"^cover points: (\d+) of (\d+) hit$")
        if len(unhit) != 1:
            patterns.append("exactly one unhit point")
    expect("cover check fails on the planted point", check.returncode, check.stdout, 1, patterns)

    failed = results.count(False)
    say(f"selftest: {len(results) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
