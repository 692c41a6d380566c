#!/usr/bin/env python3
import argparse
import re
import sys
from collections import Counter
from pathlib import Path

KEYWORDS = {
    "if", "else", "case", "casez", "casex", "unique", "unique0", "priority", "for", "foreach",
    "while", "do", "begin", "end", "endcase", "assign", "always", "always_ff", "always_comb",
    "always_latch", "initial", "final", "function", "endfunction", "task", "endtask", "return",
    "module", "endmodule", "generate", "endgenerate", "default", "import", "export", "bind",
}
DECLARATIONS = {
    "logic", "bit", "byte", "int", "integer", "shortint", "longint", "reg", "wire", "genvar",
    "localparam", "parameter", "typedef", "input", "output", "inout", "automatic", "static",
    "const", "var", "struct", "enum", "union", "real", "string",
}
CONTROL_END = re.compile(
    r"(^|_)(valid|vld|ready|rdy|en|enable|we|re|req|ack|grant|granted|pop|push|flush|stall|busy|"
    r"full|empty|state|st|start|done|hold|up|down|go|ok|hit|sel)$")
CONTROL_PART = re.compile(r"cnt|count|ptr|credit|cred(_|$)|avail|timer|wait|(^|_)state(_|$)")
LITERAL = re.compile(r"(\d+)?'([sS]?)([bBoOdDhH])([0-9a-fA-FxXzZ_]+)|'([01])(?![\w'])")
DECIMAL = re.compile(r"(?<![\w'$.])(\d+)(?![\w'.])")

# one-line fault operators, in the order they are offered
OPERATORS = [
    "equality",
    "relational",
    "logical",
    "bitwise",
    "arithmetic",
    "negation",
    "constant",
    "condition",
]


def strip_comments(lines):
    code = []
    in_block = False
    for text in lines:
        out = []
        i = 0
        in_string = False
        while i < len(text):
            if in_block:
                end = text.find("*/", i)
                if end < 0:
                    i = len(text)
                else:
                    in_block = False
                    i = end + 2
                continue
            ch = text[i]
            if in_string:
                out.append(ch)
                if ch == "\\" and i + 1 < len(text):
                    out.append(text[i + 1])
                    i += 1
                elif ch == '"':
                    in_string = False
                i += 1
                continue
            if ch == '"':
                in_string = True
                out.append(ch)
                i += 1
            elif text.startswith("//", i):
                break
            elif text.startswith("/*", i):
                in_block = True
                i += 2
            else:
                out.append(ch)
                i += 1
        code.append("".join(out).rstrip())
    return code


def depth_change(text):
    depth = 0
    for ch in text:
        if ch in "([{":
            depth += 1
        elif ch in ")]}":
            depth -= 1
    return depth


def close_paren(text, start):
    depth = 0
    for i in range(start, len(text)):
        if text[i] == "(":
            depth += 1
        elif text[i] == ")":
            depth -= 1
            if depth == 0:
                return i
    return -1


def assignment_op(text, start):
    depth = 0
    i = start
    while i < len(text):
        ch = text[i]
        if ch in "([{":
            depth += 1
        elif ch in ")]}":
            depth -= 1
        elif depth == 0:
            if text.startswith("<=", i) and not text.startswith("<<=", i - 1):
                return i, i + 2
            if ch == "=" and text[i + 1:i + 2] != "=" and (i == 0 or text[i - 1] not in "=!<>"):
                if i > 0 and text[i - 1] in "+-|&^*":
                    return i - 1, i + 1
                return i, i + 1
            if ch in ";?":
                return None
        i += 1
    return None


def case_label(text):
    # a case item: constants before a single colon at depth 0, then a statement or begin
    depth = 0
    for i, ch in enumerate(text):
        if ch in "([{":
            depth += 1
        elif ch in ")]}":
            depth -= 1
        elif depth == 0 and ch == ":" and text[i + 1:i + 2] != ":" and text[i - 1:i] != ":":
            head = text[:i]
            if "=" in head or "?" in head or not head.strip():
                return None
            return i + 1
        elif depth == 0 and ch in "=?;":
            return None
    return None


def is_control_line(text):
    t = text.replace("<=", " le ").replace(">=", " ge ").replace("==", " eq ").replace("!=", " ne ")
    if any(op in t for op in (" le ", " ge ", " eq ", " ne ", "&&", "||", "?")):
        return True
    return bool(re.search(r"(?<![<])<(?![<])|(?<![>-])>(?![>])", t))


def lhs_name(lhs):
    names = re.findall(r"[A-Za-z_]\w*", re.sub(r"\[[^\]]*\]", "", lhs))
    return names[-1].lower() if names else ""


def is_control_name(name):
    base = re.sub(r"(_q|_d|_next|_nxt|_s\d+|_r)+$", "", name)
    if CONTROL_END.search(base):
        return True
    return bool(CONTROL_PART.search(base))


def statement_end(code, number, depth):
    """Last line of a statement that continues past line number."""
    last = number
    while depth > 0 or ";" not in code[last - 1]:
        if last == len(code):
            break
        last += 1
        depth += depth_change(code[last - 1])
    return last


def scan_file(path):
    """Candidate lines of one file as (line number, kind, region start, defines)."""
    lines = path.read_text().split("\n")
    code = strip_comments(lines)
    macros = []
    in_case = 0
    block_depth = 0
    reset_depth = None
    skip_depth = 0
    skip_until_semicolon = False
    in_header = False
    header_depth = 0
    result = []
    number = 0
    while number < len(code):
        number += 1
        text = code[number - 1]
        stripped = text.strip()
        if not stripped:
            continue

        # preprocessor
        if stripped.startswith("`"):
            words = stripped.split()
            arg = words[1] if len(words) > 1 else ""
            if words[0] == "`ifdef":
                macros.append((arg, True))
            elif words[0] == "`ifndef":
                macros.append((arg, False))
            elif words[0] == "`else" and macros:
                macros[-1] = (macros[-1][0], not macros[-1][1])
            elif words[0] == "`endif" and macros:
                macros.pop()
            continue
        defines = tuple(macros)

        # begin and end nesting, and the reset branch of a flop block
        opened = len(re.findall(r"\bbegin\b", text))
        closed = len(re.findall(r"\bend\b", text))
        depth_before = block_depth
        block_depth += opened - closed
        if reset_depth is not None and block_depth - opened <= reset_depth:
            reset_depth = None

        # module header, function headers, instances and declarations
        if in_header:
            header_depth += depth_change(text)
            if header_depth <= 0 and stripped.endswith(";"):
                in_header = False
            continue
        if skip_until_semicolon:
            skip_depth += depth_change(text)
            if skip_depth <= 0 and ";" in stripped:
                skip_until_semicolon = False
            continue
        first = re.match(r"[A-Za-z_]\w*", stripped)
        first_word = first.group(0) if first else ""
        if first_word in ("module", "interface", "package"):
            header_depth = depth_change(text)
            in_header = not (header_depth <= 0 and stripped.endswith(";"))
            continue
        if first_word in ("function", "task") or first_word in DECLARATIONS or (
                first_word not in KEYWORDS and re.match(
                    r"[A-Za-z_]\w*(\s*::\s*\w+)?(\s*\[[^\]]*\])*\s+(#\s*\(|[A-Za-z_]\w*)",
                    stripped)):
            skip_depth = depth_change(text)
            skip_until_semicolon = not (skip_depth <= 0 and ";" in stripped)
            continue

        # statement start
        start = len(text) - len(text.lstrip())
        rest = text[start:]
        while True:
            m = re.match(r"(end|else|begin)\b\s*(:\s*\w+\s*)?", rest)
            if not m or m.end() == 0:
                break
            start += m.end()
            rest = text[start:]
        word_match = re.match(r"[A-Za-z_]\w*", rest)
        word = word_match.group(0) if word_match else ""
        if word in ("case", "casez", "casex") or (word in ("unique", "unique0", "priority")
                                                   and re.match(r"\w+\s+case", rest)):
            in_case += 1
            continue
        if word == "endcase":
            in_case = max(0, in_case - 1)
            continue
        if not rest or word in ("for", "foreach", "while", "always", "always_ff", "always_comb",
                                "always_latch", "initial", "final", "generate", "endgenerate",
                                "endmodule", "endfunction", "endtask", "import", "bind"):
            continue
        if word == "default" or (in_case and word != "if"):
            label_end = rest.find(":") + 1 if word == "default" else case_label(rest)
            if label_end:
                rest = rest[label_end:].lstrip()
                start = len(text) - len(rest)
                if not rest or rest.startswith("begin"):
                    continue
                word_match = re.match(r"[A-Za-z_]\w*", rest)
                word = word_match.group(0) if word_match else ""

        # if condition, possibly over several lines
        if word == "if":
            paren = rest.find("(")
            if paren < 0:
                continue
            if re.match(r"if\s*\(\s*!\s*rst_n\s*\)", rest):
                reset_depth = depth_before
            following = next((line.strip() for line in code[number:] if line.strip()), "")
            if re.match(r"\$(error|fatal|warning|info|display)\b", following):
                continue
            result.append((number, "control", start + paren, defines))
            if close_paren(rest, paren) < 0:
                last = statement_end(code, number, depth_change(rest))
                for extra in range(number + 1, last + 1):
                    if code[extra - 1].strip():
                        result.append((extra, "control", 0, defines))
                number = last
            continue

        # assignment or return, taking one kind for the whole statement
        if word == "assign":
            start += len("assign")
        if word == "return":
            region = start + len("return")
            name = ""
        else:
            found = assignment_op(text, start)
            if found is None:
                continue
            name = lhs_name(text[start:found[0]])
            region = found[1]
        last = number
        if not (";" in text[region:] and depth_change(text[region:]) <= 0):
            last = statement_end(code, number, depth_change(text[region:]))
        body = " ".join([text[region:]] + code[number:last])
        constant = re.fullmatch(r"\s*(\d*'[sS]?[bBoOdDhH]?[0-9a-fA-F_]+|[A-Z]\w*)\s*;\s*", body)
        counter = name and re.search(r"\b%s\b[^;]*[+-]\s*\d*'[bdh]?1\b" % re.escape(name), body.lower())
        control = (reset_depth is not None or constant is not None or bool(counter)
                   or is_control_name(name) or is_control_line(body))
        kind = "control" if control else "data"
        result.append((number, kind, region, defines))
        for extra in range(number + 1, last + 1):
            if code[extra - 1].strip():
                result.append((extra, kind, 0, defines))
        number = last
    return lines, code, result


def protected_spans(code):
    spans = []
    depth = 0
    begin = 0
    for i, ch in enumerate(code):
        if ch == "[":
            if depth == 0:
                begin = i
            depth += 1
        elif ch == "]":
            depth -= 1
            if depth == 0:
                spans.append((begin, i + 1))
    # cast widths such as (W + 1)'(x)
    for i, ch in enumerate(code):
        if ch == "'" and i > 0 and code[i - 1] == ")":
            depth = 0
            for j in range(i - 1, -1, -1):
                if code[j] == ")":
                    depth += 1
                elif code[j] == "(":
                    depth -= 1
                    if depth == 0:
                        spans.append((j, i))
                        break
    for m in LITERAL.finditer(code):
        if m.group(1):
            spans.append((m.start(1), m.end(1)))
    # replication counts
    for m in re.finditer(r"\d+\s*\{", code):
        spans.append((m.start(), m.end()))
    return spans


def inside(position, spans):
    return any(a <= position < b for a, b in spans)


def previous_char(code, i):
    j = i - 1
    while j >= 0 and code[j] == " ":
        j -= 1
    return code[j] if j >= 0 else ""


def is_binary(code, i):
    prev = previous_char(code, i)
    return bool(prev) and (prev.isalnum() or prev in "_)]}'$")


def flip_literal(m):
    if m.group(5) is not None:
        return "'" + ("1" if m.group(5) == "0" else "0")
    width, signed, base, digits = m.group(1) or "", m.group(2), m.group(3), m.group(4)
    clean = digits.replace("_", "")
    if re.search(r"[xXzZ]", clean):
        return None
    radix = {"b": 2, "o": 8, "d": 10, "h": 16}[base.lower()]
    value = int(clean, radix) ^ 1
    if radix == 2:
        text = format(value, "b").zfill(len(clean))
    elif radix == 8:
        text = format(value, "o").zfill(len(clean))
    elif radix == 16:
        text = format(value, "x").zfill(len(clean))
    else:
        text = str(value)
    return f"{width}'{signed}{base}{text}"


def mutations(code, region, line_kind):
    """Every one-operator change of code[region:], in operator order."""
    spans = protected_spans(code)
    found = {name: [] for name in OPERATORS}

    def add(name, a, b, new):
        if a >= region and not inside(a, spans):
            found[name].append(code[:a] + new + code[b:])

    i = region
    while i < len(code):
        two = code[i:i + 2]
        three = code[i:i + 3]
        ch = code[i]
        if three in ("<<<", ">>>", "===", "!=="):
            i += 3
            continue
        if two in ("<<", ">>", "->", "=>", "::", "**", "+:", "-:"):
            i += 2
            continue
        if two == "==":
            add("equality", i, i + 2, "!=")
            i += 2
            continue
        if two == "!=":
            add("equality", i, i + 2, "==")
            i += 2
            continue
        if two == "<=":
            add("relational", i, i + 2, "<")
            i += 2
            continue
        if two == ">=":
            add("relational", i, i + 2, ">")
            i += 2
            continue
        if ch == "<":
            add("relational", i, i + 1, "<=")
        elif ch == ">":
            add("relational", i, i + 1, ">=")
        elif two == "&&":
            add("logical", i, i + 2, "||")
            i += 2
            continue
        elif two == "||":
            add("logical", i, i + 2, "&&")
            i += 2
            continue
        elif ch in "&|^" and is_binary(code, i) and code[i + 1:i + 2] not in ("=", "~"):
            add("bitwise", i, i + 1, {"&": "|", "|": "&", "^": "|"}[ch])
        elif ch in "+-" and is_binary(code, i) and code[i + 1:i + 2] not in ("=", ch):
            add("arithmetic", i, i + 1, "-" if ch == "+" else "+")
        elif ch == "!" and code[i + 1:i + 2] != "=":
            add("negation", i, i + 1, "")
        elif ch == "~":
            add("negation", i, i + 1, "")
        i += 1

    for m in LITERAL.finditer(code):
        new = flip_literal(m)
        if new is not None:
            add("constant", m.start(), m.end(), new)
    literal_spans = [(m.start(), m.end()) for m in LITERAL.finditer(code)]
    for m in DECIMAL.finditer(code):
        if not inside(m.start(), literal_spans):
            add("constant", m.start(), m.end(), str(int(m.group(1)) ^ 1))

    # the whole condition of a one-line if
    if line_kind == "control" and code[region:region + 1] == "(":
        closing = close_paren(code, region)
        if closing > region + 1:
            found["condition"].append(code[:region] + "(1'b0)" + code[closing + 1:])
    return [(name, text) for name in OPERATORS for text in found[name] if text != code]


def candidates(root):
    rows = []
    for path in sorted((root / "rtl").glob("lbn_*.sv")):
        name = path.name
        if name.endswith("_chk.sv") or name.endswith("_pkg.sv") or name == "lbn_d2d.sv":
            continue
        _, _, found = scan_file(path)
        for number, kind, _, defines in found:
            rows.append((f"rtl/{name}", number, kind, defines))
    return rows


def test_lists(root):
    lists = {}
    for path in sorted((root / "dv" / "unit").glob("*_tb.f")):
        entries = [line.strip() for line in path.read_text().split("\n") if line.strip()]
        defines = set()
        for entry in entries:
            defines.update(re.findall(r"\+define\+(\w+)", entry))
        lists[path.stem] = (set(entries), defines, len(entries))
    return lists


def pick_test(root, file, defines, lists):
    def eligible(name):
        entries, defined, _ = lists[name]
        if file not in entries:
            return False
        return all((macro in defined) == state for macro, state in defines)

    names = [name for name in lists if eligible(name)]
    own = Path(file).stem + "_tb"
    if own in names:
        return own
    if "lbn_wrappers_tb" in names:
        return "lbn_wrappers_tb"
    if names:
        return min(names, key=lambda name: (lists[name][2], name))
    top = root / "dv" / "tests" / "cases" / "top_tests.txt"
    for line in top.read_text().split("\n") if top.exists() else []:
        fields = line.split()
        if fields and not fields[0].startswith("#"):
            return f"top_{fields[0]}_{fields[1]}"
    return "none"


def normal(text):
    return " ".join(text.split())


def is_code(text):
    stripped = text.strip()
    return bool(stripped) and not stripped.startswith("//")


# the nearest code lines above and below a line tell apart several lines with
# the same text. they are kept in the table joined by a literal backslash-n.
CONTEXT = 4
JOIN = "\\n"


def neighbours(lines, number, count=CONTEXT):
    above = [normal(lines[i]) for i in range(number - 2, -1, -1) if is_code(lines[i])][:count]
    below = [normal(lines[i]) for i in range(number, len(lines)) if is_code(lines[i])][:count]
    return JOIN.join(above), JOIN.join(below)


# recorded neighbours still found near the line, in a window twice as wide so
# that a line inserted beside it costs one point, not all of them
def agreement(recorded, present):
    return sum((Counter(recorded.split(JOIN)) & Counter(present.split(JOIN))).values())


# an edit moves a drawn line, so the fault is placed by its text, whitespace
# runs counted as one space. the neighbours pick one of several lines with that
# text, and a tie is refused rather than guessed.
def find_line(lines, old, above, below):
    found = [i + 1 for i, line in enumerate(lines) if normal(line) == normal(old)]
    if len(found) < 2:
        return (found[0] if found else 0), found
    score = {}
    for number in found:
        near = neighbours(lines, number, 2 * CONTEXT)
        score[number] = agreement(above, near[0]) + agreement(below, near[1])
    best = max(score.values())
    chosen = [number for number in found if score[number] == best]
    if best == 0 or len(chosen) > 1:
        return -1, found
    return chosen[0], found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=["list", "pick", "apply"])
    parser.add_argument("--root", default=".")
    parser.add_argument("--count", type=int, default=0)
    parser.add_argument("--first-id", type=int, default=1)
    parser.add_argument("--table", default="")
    parser.add_argument("--file", default="")
    parser.add_argument("--line", type=int, default=0)
    parser.add_argument("--old", default="")
    parser.add_argument("--new", default="")
    parser.add_argument("--above", default="")
    parser.add_argument("--below", default="")
    parser.add_argument("--dry-run", action="store_true")
    args = parser.parse_args()
    root = Path(args.root)

    if args.command == "list":
        for file, number, kind, _ in candidates(root):
            print(f"{kind}\t{file}\t{number}")
        return 0

    if args.command == "pick":
        # shuffled candidates on stdin, first --count usable lines become rows
        taken = set()
        if args.table and Path(args.table).exists():
            for row in Path(args.table).read_text().split("\n")[1:]:
                fields = row.split("\t")
                if len(fields) >= 6:
                    taken.add((fields[1], normal(fields[4])))
        lists = test_lists(root)
        scanned = {}
        next_id = args.first_id
        picked = 0
        for entry in sys.stdin:
            if picked == args.count:
                break
            kind, file, number = entry.rstrip("\n").split("\t")
            number = int(number)
            if file not in scanned:
                scanned[file] = scan_file(root / file)
            lines, code, found = scanned[file]
            match = [item for item in found if item[0] == number]
            if not match:
                continue
            _, _, region, defines = match[0]
            options = mutations(code[number - 1], region, kind)
            old = lines[number - 1].strip()
            if not options or (file, normal(old)) in taken:
                continue
            _, new_code = options[number % len(options)]
            raw = lines[number - 1]
            new = (new_code + raw[len(code[number - 1]):]).strip()
            test = pick_test(root, file, defines, lists)
            above, below = neighbours(lines, number)
            print("\t".join([str(next_id), file, str(number), kind, old, new, test, "drawn",
                             above, below]))
            taken.add((file, normal(old)))
            next_id += 1
            picked += 1
        if picked < args.count:
            print(f"only {picked} of {args.count} lines could be drawn", file=sys.stderr)
            return 1
        return 0

    if args.command == "apply":
        path = root / args.file
        lines = path.read_text().split("\n")
        number, found = find_line(lines, args.old, args.above, args.below)
        if number == 0:
            print(f"{args.file}: no line holds the text of line {args.line}", file=sys.stderr)
            return 3
        if number < 0:
            where = ", ".join(str(n) for n in found)
            print(f"{args.file}: lines {where} hold the text of line {args.line} and their "
                  "neighbours do not tell them apart", file=sys.stderr)
            return 4
        if number != args.line:
            print(f"{args.file}: line {args.line} moved to {number}", file=sys.stderr)
        if args.dry_run:
            return 0
        raw = lines[number - 1]
        lines[number - 1] = raw[:len(raw) - len(raw.lstrip())] + args.new
        path.write_text("\n".join(lines))
        return 0
    return 1


if __name__ == "__main__":
    sys.exit(main())
