#!/usr/bin/env python3
"""Candidate lines and fault operators for the mutant draw."""

import re
import sys
from pathlib import Path

OPERATORS = [
    "invert_condition",
    "swap_and_or",
    "off_by_one",
    "stuck_zero",
    "stuck_one",
    "drop_term",
    "swap_mux",
    "negate_compare",
    "swap_bitwise",
]

CONTROL_WORDS = {
    "valid", "ready", "state", "busy", "stall", "kill", "flush", "issue", "issued", "grant",
    "gnt", "req", "credit", "credits", "count", "cnt", "ptr", "pointer", "full", "empty", "en",
    "enable", "halt", "run", "blocked", "pending", "start", "done", "last", "first", "sel",
    "fire", "ack", "take", "wait", "irq", "fault", "err", "error", "hit", "miss", "loss",
    "replay", "commit", "release", "redirect", "active", "step", "break", "head", "tail",
    "push", "pop", "left", "mode", "urgent", "eligible", "placed", "won", "win", "lost",
}
DECLARATION = re.compile(
    r"^\s*(input|output|inout|logic|wire|reg|bit|int|localparam|parameter|typedef|import|module|"
    r"endmodule|function|endfunction|task|endtask|genvar|for\s*\(|end|begin|default|unique|"
    r"always|`|\)|\(|assert|assume|cover|else\s*$|case)")


def candidate_lines(path):
    # Yield logic lines outside assertion blocks, with the operators that apply
    skipping = 0
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        stripped = text.strip()
        if stripped.startswith("`ifndef SYNTHESIS"):
            skipping += 1
            continue
        if skipping:
            if stripped.startswith("`ifdef") or stripped.startswith("`ifndef"):
                skipping += 1
            elif stripped.startswith("`endif"):
                skipping -= 1
            continue
        if not stripped or stripped.startswith("//") or "`" in stripped or "$" in stripped:
            continue
        code = stripped.split("//", 1)[0].rstrip()
        if DECLARATION.match(code) and not code.startswith(("if ", "if(")):
            continue
        if not (code.startswith(("assign ", "if ", "end else if")) or "<=" in code or
                re.search(r"[^=!<>]=[^=]", code)):
            continue
        operators = [name for name in OPERATORS if apply(name, code) not in (None, code)]
        if operators:
            kind = "control" if is_control(code) else "datapath"
            yield number, code, kind, operators


def is_control(code):
    # Control when a condition or any name part is a control word
    if code.startswith(("if", "end else if")):
        return True
    parts = set()
    for name in re.findall(r"[A-Za-z_]\w*", code):
        parts.update(part.lower() for part in re.findall(r"[A-Z]?[a-z0-9]+|[A-Z]+(?![a-z])", name))
    return bool(parts & CONTROL_WORDS)


def constant_value(text):
    # Return 0 or 1 for a literal all-zero or one-bit-one value, else None
    text = text.strip()
    if re.fullmatch(r"'0|\d*'[bdh]0+|0", text):
        return 0
    if re.fullmatch(r"'1|1'[bd]1|1", text):
        return 1
    return None


def split_assignment(code):
    match = re.match(r"^(assign\s+)?(.+?)\s*(<=|=)\s*(.+);$", code)
    if not match or match.group(2).startswith(("if", "for")):
        return None
    return match


def apply(operator, code):
    if operator == "invert_condition":
        match = re.match(r"^((?:end else )?if\s*)\((.*)\)(\s*begin)?$", code)
        if match:
            return f"{match.group(1)}(!({match.group(2)})){match.group(3) or ''}"
        return None
    if operator == "swap_and_or":
        match = re.search(r"&&|\|\|", code)
        if match:
            swapped = "||" if match.group(0) == "&&" else "&&"
            return code[:match.start()] + swapped + code[match.end():]
        return None
    if operator == "off_by_one":
        for match in re.finditer(r"(?<![\w'\[:$])(\d+)'\((\d+)\)|(?<![\w'\[:])(\d+)(?![\w'\]:])",
                                 code):
            if match.group(1):
                return (code[:match.start()] + f"{match.group(1)}'({int(match.group(2)) + 1})" +
                        code[match.end():])
            inside_brackets = code[:match.start()].count("[") > code[:match.start()].count("]")
            if not inside_brackets:
                return code[:match.start()] + str(int(match.group(3)) + 1) + code[match.end():]
        return None
    if operator in ("stuck_zero", "stuck_one"):
        match = split_assignment(code)
        if not match:
            return None
        wanted = 0 if operator == "stuck_zero" else 1
        if constant_value(match.group(4)) is not None:
            return None
        value = "'0" if wanted == 0 else "'1"
        return code[:match.start(4)] + value + ";"
    if operator == "drop_term":
        match = re.search(r"\s\+\s+([\w.\[\]']+|\w+'\([^()]*\))(?=\s*[;)])", code)
        if match and split_assignment(code):
            return code[:match.start()] + code[match.end():]
        return None
    if operator == "swap_mux":
        if code.count(" ? ") != 1 or code.count(" : ") != 1:
            return None
        match = re.search(r" \? (.+?) : (.+?)(;|\)$|\))", code)
        if match:
            return (code[:match.start()] + f" ? {match.group(2)} : {match.group(1)}" +
                    code[match.end(2):])
        return None
    if operator == "negate_compare":
        match = re.search(r"==|!=|(?<![<>=!])<(?![<=])|>=", code)
        if match and "<=" not in code[:match.start()] or (match and code.startswith("if")):
            table = {"==": "!=", "!=": "==", "<": ">=", ">=": "<"}
            return code[:match.start()] + table[match.group(0)] + code[match.end():]
        return None
    if operator == "swap_bitwise":
        match = re.search(r"(?<![&|~])\s([&|])\s(?![&|])", code)
        if match:
            swapped = "|" if match.group(1) == "&" else "&"
            return code[:match.start(1)] + swapped + code[match.end(1):]
        return None
    raise ValueError(operator)


def expand(file_list, seen=None):
    seen = seen if seen is not None else set()
    sources = []
    for line in Path(file_list).read_text().splitlines():
        words = line.split("//", 1)[0].split()
        if len(words) == 2 and words[0] in ("-f", "-F") and words[1] not in seen:
            seen.add(words[1])
            sources += expand(words[1], seen)
        elif len(words) == 1 and not words[0].startswith(("+", "-")):
            sources.append(words[0])
    return sources


def unit_test(path):
    # Pick a unit test that builds this file: the unit's own first, a random one first
    unit = Path(path).parts[1]
    found = []
    for listing in sorted(Path("dv/tests").glob("*.list")):
        for line in listing.read_text().splitlines():
            words = line.split("#", 1)[0].split()
            if len(words) < 4 or not words[1].startswith("dv/unit/"):
                continue
            if path in expand(words[1]):
                found.append((words[1].split("/")[2] != unit, "random" not in words[0], words[0]))
    return min(found)[2] if found else "none"


def main():
    if sys.argv[1] == "candidates":
        # Print FILE<TAB>LINE<TAB>KIND<TAB>OPERATORS for each file given
        for path in sys.argv[2:]:
            for number, _, kind, operators in candidate_lines(path):
                print(f"{path}\t{number}\t{kind}\t{','.join(operators)}")
    elif sys.argv[1] == "mutate":
        # Print the old and new text of one line under one operator
        path, number, operator = sys.argv[2], int(sys.argv[3]), sys.argv[4]
        code = Path(path).read_text().splitlines()[number - 1].strip().split("//", 1)[0].rstrip()
        print(code)
        print(apply(operator, code))
    elif sys.argv[1] == "test":
        print(unit_test(sys.argv[2]))
    else:
        sys.exit(f"unknown command {sys.argv[1]}")


if __name__ == "__main__":
    main()
