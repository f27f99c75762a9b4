#!/usr/bin/env python3
"""Mutation operators for RTL lines: list candidates, build table rows, apply a row."""

import re
import sys

# OPERATORS
# Each operator turns the first match of its pattern into its replacement.
OPERATORS = [
    ("eq_to_ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne_to_eq", r"!=(?!=)", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("lt_to_le", r"(?<![<=])<(?![<=])", "<="),
    ("gt_to_ge", r"(?<![>=-])>(?![>=])", ">="),
    ("plus_to_minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus_to_plus", r"(?<![-])-(?![-:>])", "+"),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("drop_not", r"!(?!=)", ""),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|valid|ready|grant|state|last|squash|commit|pending|full|empty|"
    r"stall|hold|flush|ptr|count|head|tail|busy|done|stop|trap)\w*", re.IGNORECASE)


def code_part(text):
    return text.split("//", 1)[0]


def width_spans(code):
    """Spans of range-select bounds ([a-1:0]) and cast widths ((W + 1)'(x)).

    An operator there changes a width, not the logic, and the mutated copy
    fails lint instead of a test, so no operator applies inside them.
    """
    spans = []
    stack = []
    for index, char in enumerate(code):
        if char == "[":
            stack.append(index)
        elif char == "]" and stack:
            start = stack.pop()
            inner = code[start + 1:index]
            if re.search(r"(?<![+-]):", inner):
                spans.append((start, index))
    for match in re.finditer(r"\(([^()]*)\)'", code):
        spans.append((match.start(), match.end()))
    return spans


def operator_matches(code, pattern):
    spans = width_spans(code)
    for match in re.finditer(pattern, code):
        if not any(start <= match.start() <= end for start, end in spans):
            yield match


def skip_line(text):
    stripped = code_part(text).strip()
    if not stripped:
        return True
    if re.match(r"(for|generate)\b", stripped):
        # Loop bounds only move an index out of range, which tells nothing
        return True
    return stripped.startswith(("import", "localparam", "parameter", "typedef",
                                "module", "endmodule", "`", "assert", "input",
                                "output", "logic", "bind"))


def applicable(text):
    code = code_part(text)
    for name, pattern, _ in OPERATORS:
        if next(operator_matches(code, pattern), None):
            yield name


def candidates(path):
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    for number, text in enumerate(lines, start=1):
        if skip_line(text) or not list(applicable(text)):
            continue
        kind = "control" if CONTROL_WORDS.search(code_part(text)) else "data"
        print(f"{path}\t{number}\t{kind}")


def mutate_text(text, operator):
    for name, pattern, replacement in OPERATORS:
        if name == operator:
            code = code_part(text)
            rest = text[len(code):]
            match = next(operator_matches(code, pattern), None)
            if not match:
                raise SystemExit(f"operator {operator} does not apply to: {text}")
            return code[:match.start()] + replacement + code[match.end():] + rest
    raise SystemExit(f"unknown operator {operator}")


def row(path, number, kind, unit, test, ident):
    with open(path, encoding="utf-8") as handle:
        text = handle.read().split("\n")[int(number) - 1]
    names = list(applicable(text))
    # The operator is picked from the applicable ones by the line number, so the
    # choice is fixed once the line is drawn.
    operator = names[int(number) % len(names)]
    new = mutate_text(text, operator)
    print("\t".join([f"M{int(ident):02d}", unit, path, number, kind, operator,
                     text.strip(), new.strip(), test]))


def apply(root, path, number, old, new):
    full = f"{root}/{path}"
    with open(full, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    index = int(number) - 1
    if lines[index].strip() != old:
        raise SystemExit(f"line {path}:{number} no longer reads: {old}")
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new
    with open(full, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))


def main():
    command = sys.argv[1]
    if command == "candidates":
        candidates(sys.argv[2])
    elif command == "row":
        row(*sys.argv[2:8])
    elif command == "apply":
        apply(*sys.argv[2:7])
    else:
        raise SystemExit(f"unknown command {command}")


if __name__ == "__main__":
    main()
