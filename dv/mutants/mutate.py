#!/usr/bin/env python3
# =============================================================================
# mutate.py : fault operators and their application to a copy
# =============================================================================
"""Usage: mutate.py TREE FILE LINE OLD NEW

Replaces the line of FILE in TREE whose text is OLD by NEW, keeping its
indentation. The line is looked for near LINE in FILE, then in the other
files of the same folder. Prints the file and line changed, or "line gone".
"""

import os
import re
import sys

OPERATORS = ["invert_condition", "swap_comparison", "off_by_one", "drop_term", "swap_ternary",
             "stuck_handshake"]

HANDSHAKE = re.compile(
    r"^(assign\s+)?([\w.]*(valid|ready|start|done|request|grant|accept|push|pop|last))(\[[^\]]*\])?"
    r"\s*(<=|=)\s*(.+);$"
)
COMPARE = re.compile(r"(==|!=|>=|(?<![<>=])>(?![>=])|(?<![<=])<(?![<=]))")
SWAP = {"==": "!=", "!=": "==", ">=": ">", ">": ">=", "<": "<="}
NUMBER = re.compile(r"(?<![\w'$.])(\d+'[dh])?(\d+)(?![\w'])")
PARENS = r"\((?:[^()]|\([^()]*\))*\)"
TERM = r"(?:!|~)?(?:\w+(?:'\w+|'" + PARENS + r")?(?:\.\w+|\[[^\]]*\])*|" + PARENS + r")"
BINARY = re.compile(r"\s+(&&|\|\||\+|-|&|\||\^)\s+" + TERM + r"(?=\s*(\)|;|,|\?|:|&&|\|\||$))")
TERNARY = re.compile(r"\?\s*(" + TERM + r")\s*:\s*(" + TERM + r")\s*;")


def condition(text):
    """Span of the parenthesised condition of an if on this line."""
    match = re.search(r"\bif\s*\(", text)
    if not match:
        return None
    depth = 0
    for i in range(match.end() - 1, len(text)):
        depth += {"(": 1, ")": -1}.get(text[i], 0)
        if depth == 0:
            return match.end(), i
    return None


def rhs_start(text):
    """Index where the right-hand side starts, so that left sides stay intact."""
    match = re.search(r"(<=|(?<![=!<>])=(?!=))", text)
    return match.end() if match and not re.search(r"\bif\s*\(", text) else 0


def numbers(text):
    """Constants outside brackets, where a change is a value and not a width."""
    for match in NUMBER.finditer(text):
        depth = text[:match.start()].count("[") - text[:match.start()].count("]")
        if depth == 0 and (match.group(2) != "0" or match.group(1)):
            yield match


def operators(text):
    found = []
    if condition(text):
        found.append("invert_condition")
    if COMPARE.search(text[rhs_start(text):]):
        found.append("swap_comparison")
    if any(numbers(text[rhs_start(text):])):
        found.append("off_by_one")
    if BINARY.search(text[rhs_start(text):]):
        found.append("drop_term")
    if TERNARY.search(text):
        found.append("swap_ternary")
    if HANDSHAKE.match(text):
        found.append("stuck_handshake")
    return found


def apply(operator, text):
    start = rhs_start(text)
    head, tail = text[:start], text[start:]
    if operator == "invert_condition":
        begin, end = condition(text)
        return text[:begin] + "!(" + text[begin:end] + ")" + text[end:]
    if operator == "swap_comparison":
        match = COMPARE.search(tail)
        return head + tail[:match.start()] + SWAP[match.group(1)] + tail[match.end():]
    if operator == "off_by_one":
        match = next(numbers(tail))
        return head + tail[:match.start(2)] + str(int(match.group(2)) + 1) + tail[match.end(2):]
    if operator == "drop_term":
        match = BINARY.search(tail)
        return head + tail[:match.start()] + tail[match.end():]
    if operator == "swap_ternary":
        match = TERNARY.search(text)
        return text[:match.start()] + f"? {match.group(2)} : {match.group(1)};" + text[match.end():]
    if operator == "stuck_handshake":
        match = HANDSHAKE.match(text)
        stuck = "1'b0" if match.group(6).strip() == "1'b1" else "1'b1"
        return text[:match.start(6)] + stuck + ";"
    raise ValueError(operator)


def locate(tree, path, line, old):
    """File and index of the line holding old, nearest the recorded line."""
    folder = os.path.dirname(path)
    others = sorted(os.path.join(folder, name) for name in os.listdir(os.path.join(tree, folder))
                    if name.endswith(".sv") and os.path.join(folder, name) != path)
    for candidate in [path] + others:
        full = os.path.join(tree, candidate)
        if not os.path.exists(full):
            continue
        lines = open(full).read().split("\n")
        hits = [i for i, text in enumerate(lines) if text.strip() == old]
        if hits and (candidate == path or len(hits) == 1):
            return candidate, lines, min(hits, key=lambda i: abs(i + 1 - line))
    return None, None, None


def main():
    tree, path, line, old, new = sys.argv[1], sys.argv[2], int(sys.argv[3]), sys.argv[4], sys.argv[5]
    found, lines, index = locate(tree, path, line, old)
    if found is None:
        print("line gone")
        sys.exit(2)
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new
    with open(os.path.join(tree, found), "w") as out:
        out.write("\n".join(lines))
    print(f"{found}:{index + 1}")


if __name__ == "__main__":
    main()
