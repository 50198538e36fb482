#!/usr/bin/env python3

import re
import sys

CONTROL_WORDS = re.compile(r"\b(if|case|casez|casex)\s*\(|\?")
CONTROL_NAMES = re.compile(
    r"(valid|ready|state|grant|req|ack|done|busy|lock|full|empty|start|stall|"
    r"pending|enable|_en\b|_sel\b)",
    re.IGNORECASE,
)
SKIPPED = re.compile(
    r"^\s*(`|module\b|endmodule\b|input\b|output\b|inout\b|parameter\b|"
    r"localparam\b|genvar\b|integer\b|function\b|endfunction\b|task\b|endtask\b|"
    r"generate\b|endgenerate\b|for\b|begin\b|end\b|endcase\b|default\s*:\s*;|\)|\(|#\(|\.[A-Z][A-Z0-9_]*\s*\()"
)
DECLARATION = re.compile(r"^\s*(wire|reg)\b")


def code_part(line):
    return line.split("//", 1)[0].rstrip()


CONSTANT_INDEX = re.compile(r"^[A-Z0-9_ +\-*()]+$")


def bracket_ranges(code):
    """Spans of [...] that hold a range or a constant index, left alone by arithmetic faults."""
    spans = []
    stack = []
    for position, char in enumerate(code):
        if char == "[":
            stack.append(position)
        elif char == "]" and stack:
            start = stack.pop()
            content = code[start + 1 : position]
            if ":" in content or CONSTANT_INDEX.match(content):
                spans.append((start, position))
    return spans


def inside(spans, position):
    return any(start < position < end for start, end in spans)


def compare_le(code, symbol):
    """Position of a '<=' or '>=' that compares, never the nonblocking assignment."""
    depth = 0
    seen_assignment = False
    position = 0
    while position < len(code) - 1:
        char = code[position]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        pair = code[position : position + 2]
        if pair == symbol and code[position - 1 : position] not in ("<", ">", "="):
            if symbol == ">=" or depth > 0 or seen_assignment:
                return position
            seen_assignment = True
            position += 2
            continue
        if char == "=" and depth == 0 and pair != "==" and code[position - 1] not in "=!<>":
            seen_assignment = True
        position += 1
    return -1


def strict_compare(code, symbol):
    for match in re.finditer(re.escape(symbol), code):
        position = match.start()
        before = code[position - 1 : position]
        after = code[position + 1 : position + 2]
        if symbol == "<" and (after in "<=" and after != "" or before == "<"):
            continue
        if symbol == ">" and (after in ">=" and after != "" or before in (">", "-", "=")):
            continue
        return position
    return -1


def replace_at(code, position, length, text):
    return code[:position] + text + code[position + length :]


def op_simple(pattern, text):
    regex = re.compile(pattern)

    def apply(code):
        match = regex.search(code)
        if match is None:
            return None
        return replace_at(code, match.start(), match.end() - match.start(), text)

    return apply


def op_compare_le(symbol, text):
    def apply(code):
        position = compare_le(code, symbol)
        if position < 0:
            return None
        return replace_at(code, position, 2, text)

    return apply


def op_strict(symbol, text):
    def apply(code):
        position = strict_compare(code, symbol)
        if position < 0:
            return None
        return replace_at(code, position, 1, text)

    return apply


def op_arith(symbol, text):
    def apply(code):
        spans = bracket_ranges(code)
        for match in re.finditer(re.escape(symbol), code):
            position = match.start()
            before = code[position - 1 : position]
            after = code[position + 1 : position + 2]
            if after in (":", symbol, "=", ">") or before in (symbol, "<", "'"):
                continue
            if inside(spans, position):
                continue
            # a sign in front of a literal is no operator
            left = code[:position].rstrip()
            if not left or left[-1] in "=(,?:[{":
                continue
            return replace_at(code, position, 1, text)
        return None

    return apply


def op_remove_not(code):
    for match in re.finditer(r"[!~](?![=&|^])", code):
        return replace_at(code, match.start(), 1, "")
    return None


def op_index(code):
    match = re.search(r"\[(\d+)\]", code)
    if match is None:
        return None
    value = int(match.group(1))
    new = value + 1 if value == 0 else value - 1
    return replace_at(code, match.start(), match.end() - match.start(), "[%d]" % new)


def op_constant(code):
    spans = bracket_ranges(code)
    for match in re.finditer(r"(\d+)'d(\d+)", code):
        width = int(match.group(1))
        value = int(match.group(2))
        new = value + 1 if value + 1 < (1 << width) else value - 1
        return replace_at(
            code, match.start(), match.end() - match.start(), "%d'd%d" % (width, new)
        )
    for match in re.finditer(r"(?<![\w'.$])(\d+)(?![\w'.])", code):
        if inside(spans, match.start()):
            continue
        value = int(match.group(1))
        return replace_at(code, match.start(), match.end() - match.start(), str(value + 1))
    return None


OPERATORS = [
    op_simple(r"(?<![=!<>])==(?!=)", "!="),
    op_simple(r"!=(?!=)", "=="),
    op_simple(r"&&", "||"),
    op_simple(r"\|\|", "&&"),
    op_compare_le("<=", "<"),
    op_compare_le(">=", ">"),
    op_strict("<", "<="),
    op_strict(">", ">="),
    op_simple(r"1'b1", "1'b0"),
    op_simple(r"1'b0", "1'b1"),
    op_remove_not,
    op_arith("+", "-"),
    op_arith("-", "+"),
    op_index,
    op_constant,
]


def mutate(line):
    """The first operator that applies, on the code part of the line."""
    code = code_part(line)
    if not code.strip() or "\t" in line or '"' in code:
        return None
    if SKIPPED.match(code):
        return None
    if DECLARATION.match(code) and "=" not in code:
        return None
    for operator in OPERATORS:
        new = operator(code)
        if new is not None and new != code:
            return new.strip()
    return None


def classify(line):
    code = code_part(line)
    if CONTROL_WORDS.search(code) or CONTROL_NAMES.search(code):
        return "control"
    return "data"


def candidates(files):
    for name in files:
        in_comment = False
        with open(name) as handle:
            for number, line in enumerate(handle, 1):
                line = line.rstrip("\n")
                if in_comment:
                    if "*/" in line:
                        in_comment = False
                    continue
                if "/*" in line:
                    in_comment = "*/" not in line
                    continue
                new = mutate(line)
                if new is None:
                    continue
                old = code_part(line).strip()
                print("\t".join([name, str(number), classify(line), old, new]))


def apply(name, number, old, new):
    with open(name) as handle:
        lines = handle.read().split("\n")
    index = number - 1
    if not (0 <= index < len(lines) and code_part(lines[index]).strip() == old):
        # the line may have moved, take it only where it is unique
        matches = [i for i, line in enumerate(lines) if code_part(line).strip() == old]
        if len(matches) != 1:
            print("gone" if not matches else "ambiguous")
            return 3
        index = matches[0]
    line = lines[index]
    indent = line[: len(line) - len(line.lstrip())]
    comment = line[len(code_part(line)) :]
    lines[index] = indent + new + comment
    with open(name, "w") as handle:
        handle.write("\n".join(lines))
    print(index + 1)
    return 0


def main(argv):
    if len(argv) >= 2 and argv[0] == "candidates":
        candidates(argv[1:])
        return 0
    if len(argv) == 5 and argv[0] == "apply":
        return apply(argv[1], int(argv[2]), argv[3], argv[4])
    sys.stderr.write("usage: mutate.py candidates FILE... | apply FILE LINE OLD NEW\n")
    return 2


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
